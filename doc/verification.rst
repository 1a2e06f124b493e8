Verification flow
=================

The design is verified by self-checking tests in the simulator, by the same
tests in the coverage simulator, by proofs of the properties that simulation
misses most easily, and by deliberate test bugs that the tests must catch.
``make ci`` runs all of it and is the test command of the project. What each
test checks is given in the test plan.

Continuous integration
----------------------

``make ci`` runs six targets side by side (``lint``, ``elab``, ``test``,
``coverage``, ``formal`` and ``mutants``). Each target writes its output to
``build/ci/TARGET.log``, and ``make ci`` prints a line as each target starts
and ends, with the end of the log of any target that fails. It fails when
any target fails.

The long targets share the cores as follows, so that no core idles once the
shorter targets end. The test and test-bug runs, and the coverage run's
builds and tests of the unit testbenches, are started at a lower scheduling
priority. The single-threaded proofs therefore get their cores first, and
so do the coverage run's builds and tests of the top-level testbenches,
which are the longest path of CI. When a top-level coverage build ends, the
longest test that is built starts in its place at once, ahead of the unit
builds still waiting.

.. list-table::
   :header-rows: 1

   * - target
     - share in CI
     - setting
   * - ``make test``
     - every core
     - ``JOBS``
   * - ``make coverage``
     - every core
     - ``COVERAGE_JOBS``
   * - ``make mutants``
     - 4 cores
     - ``MUTANT_JOBS``
   * - ``make formal``
     - 2 cores, one hour per proof task
     - ``FORMAL_JOBS``, ``FORMAL_TIMEOUT``
   * - ``make lint``, ``make elab``
     - not limited
     -

Outside CI the test, coverage and test-bug runs take every core unless you
set their variable, the proofs run one task at a time unless you set
``FORMAL_JOBS``, and a proof task has 1,800 s.

The test run compiles each testbench once and keeps it in a cache folder in
``build/test`` for the testbench's other tests. The coverage run compiles
through an object cache in ``build/coverage``, which CI installs, so the
runtime files that every coverage build needs are compiled only by the
first builds in a clone.

The figures below are the times of each step in one clean-clone ``make
ci`` on revision f7753b5, on an 8-core machine with no layout running. That
run took 79 minutes in all, far over the half-hour aim, and the steps that
share the cores all took longer than in the run before (37 minutes), with a
load average near 57 through the test and coverage steps. The longest path is
the coverage simulator's builds of the top-level testbenches followed by
their longest tests.

.. list-table::
   :header-rows: 1

   * - step
     - time in that run
   * - ``make lint``
     - 65 s
   * - ``make elab``
     - 5 s
   * - ``make formal``
     - 678 s
   * - ``make mutants``
     - 1,143 s
   * - ``make test``
     - 3,508 s
   * - ``make coverage``
     - 4,740 s

The coverage run joins the generated files of each top-level testbench into
as many groups as the build has jobs, so that the per-cycle code is
compiled by several processes at once. One compiler process on that code
takes most of the build otherwise. The table gives the build of ``tb_large``
with four build jobs in both forms on the same loaded 8-core machine, with
the mean load average of each build.

.. list-table::
   :header-rows: 1

   * - build of ``tb_large``, four build jobs
     - mean load average
     - time
   * - two files
     - 50
     - 1,177 s
   * - one group per build job
     - 34
     - 777 s

Elaboration takes 70 to 80 s of each build. Both forms need the same
compiler CPU time (934 s and 922 s), so the gain comes from the parallel
processes and not from less work. With the two forms run side by side,
``top_maint_temp_drift_large`` and ``top_util_mix_large`` took the same time
within 2%, and the merged coverage data of ``unit_refresh.list`` with those
two tests was the same, point by point.

Test lists
----------

Every test is one line of a list in ``dv/lists``: its name, file list, top
module, seed and plusargs. The test, coverage and test-bug runners all read
the lists through ``dv/lists/test_list.py``, so a line means the same to
each of them, and a line that cannot be read fails the run. A test passes
when the simulator exits with 0 and the log holds ``PASS`` and the test
name.

A line may begin with a mark for a known failure. Such a test is reported
as a known failure when it fails. When it passes, the run fails and asks
you to remove the mark, because the known-issues list must stay current.

.. list-table::
   :header-rows: 1

   * - mark
     - known failure in
   * - ``xfail``
     - the simulator and the coverage simulator
   * - ``xfail-simulator``
     - the simulator only
   * - ``xfail-coverage``
     - the coverage simulator only

The test and coverage runs start the longest tests first, by the times in
``dv/lists/durations.txt``. A test that the table does not name is given
the median time of its testbench. You can refresh the table from the
results of a run with
``python3 dv/lists/test_list.py durations build/test/results.txt``, or from
``build/coverage/results.txt`` with ``--run coverage``.

Coverage
--------

``make coverage`` builds each testbench of the lists once in the coverage
simulator, runs every test there with its own seed and plusargs, and merges
the counts of the passing tests by source line. A line of ``rtl/`` is
therefore hit when any instance in either build reached it. The target
fails when a test fails, when lines or branches fall below 90%, when a cover
point of ``dv/cover`` was never hit or is placed in no build, and when a
data file is missing or holds a line that cannot be read.

.. list-table::
   :header-rows: 1

   * - kind
     - one point is
     - target
   * - lines
     - a block of statements in a procedural block
     - at least 90%
   * - branches
     - an arm of an ``if``, a ``case`` or a conditional operator, also in a
       continuous assignment
     - at least 90%
   * - expressions
     - a term of a logical condition that decides its result, in procedural
       code and in continuous assignments
     - reported only
   * - cover points
     - a bin of a covergroup or a cover property of ``dv/cover``
     - every one hit

Note that the coverage simulator does not count a continuous assignment
without a condition (it has no line point of its own), a condition with
more than 32 combinations of its terms, toggles of signals, or the states
and arcs of state machines. Lines and branches of the testbenches and
models are not counted.

Every exclusion is listed in ``dv/coverage_exclusions.txt`` with its
reason. The log gives the figures per unit and every cover point with its
hit count, and ``build/coverage`` keeps the missed points (``missed.txt``),
the cover points (``cover_points.txt``) and the annotated sources.

The top-level testbenches compile their per-cycle code at ``-O1``, which
runs the top-level tests three to six times faster. The unit testbenches
are compiled without optimization, because at ``-O1`` the compiler took
over an hour on the queue testbench.

Formal proofs
-------------

``make formal`` runs every proof task of ``dv/formal`` and then the same
properties as concurrent assertions in the simulator. It prints each task
with its mode, depth and result, and fails when a task fails, times out or
is left undecided. Every proof is unbounded except the cover run of the
stretch proof, which is bounded at 55 cycles. The scope, assumptions and
properties of each proof are given in the test plan.

The times are those of the last ``make formal`` run, inside a clean-clone
``make ci`` with ``FORMAL_JOBS=2`` on a shared 8-core machine whose load
average stayed above 40. The
process time is what a task needs on one core.

.. list-table::
   :header-rows: 1

   * - task
     - property
     - mode
     - depth
     - wall time (process time)
   * - ``bsl_timing_counter:burst``, ``:plain``
     - a timing counter's legality against the load formula
     - prove
     - unbounded
     - 4 s (2 s), 4 s (2 s)
   * - ``bsl_sched_bank``
     - bank-state consistency of the scheduler with the queue, for any
       decisions that keep to the pick facts
     - prove
     - unbounded
     - 496 s (310 s)
   * - ``bsl_cmd_queue_order``
     - the queue's age order is a strict total order, and every dependency
       points at an older entry
     - prove
     - unbounded
     - 46 s (27 s)
   * - ``bsl_sched_pick:pick_one_rank``, ``:pick_two_ranks``
     - a legal candidate of the highest class present is decided in its
       cycle and first free phase, and the pick facts hold
     - prove
     - unbounded
     - 66 s (42 s), 89 s (55 s)
   * - ``bsl_sched_pick:candidates``
     - the candidate facts that the pick proof assumes
     - prove
     - unbounded
     - 96 s (61 s)
   * - ``bsl_freq_stretch:prove``
     - no command while the clock is stretched, and the real-time port held
       through an escalated switch payment, with the switch and
       initialization units
     - prove
     - unbounded
     - 108 s (65 s)
   * - ``bsl_freq_stretch:reach``
     - the stretch proof's cover points (the boot stretch, a PREA carried
       into a switch)
     - cover
     - 55 cycles
     - 263 s (142 s)
   * - ``bsl_formal_tb``
     - the same properties as concurrent assertions in the simulator
     - simulation
     - 20,000 cycles
     - 4 s

The bind file ``dv/formal/bsl_sched_bind.sv`` places the first-legal rule as
concurrent assertions in every scheduler. Both top-level file lists include
it, so every top-level test checks the rule.
