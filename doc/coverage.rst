Coverage
========

Line and branch coverage is measured with Verilator on the shipped design,
which is every file of ``rtl/bzd.f``. The macro models in ``rtl/sim`` and the
bound checkers are compiled into the same runs but are not counted. The
requirement is 90% of the lines and 90% of the branches, every exclusion with
a reason, and the cover points of the test plan.

``make coverage`` builds the top-level harness once more with
``--coverage-line`` and builds each listed unit testbench with it too. It
runs a fixed list of tests and seeds, merges the counts with
``verilator_coverage`` and prints the figures per unit and in total, the
uncovered lines and branches of each file, and the cover points that the logs
of those runs report.

Running it
----------

You run it from the repository root, and it is part of ``make ci``.

==========================================  ===================================================
Command                                     What it does
==========================================  ===================================================
``make coverage``                           builds, runs the list, merges and reports
``make coverage COVERAGE_RUNS="..."``       the same over your own list of ``test:seed`` words
``make coverage BUILD=DIR``                 puts everything under ``DIR/coverage``
==========================================  ===================================================

The list is the variable ``COVERAGE_RUNS`` in ``dv/coverage/coverage.mk``.
You add a test by adding ``NAME:SEED`` to it. A top-level test (``top_random``
or one of the groups that share its harness) runs on the coverage harness with
the plusargs of its own ``tests.mk`` entry. A unit testbench is built with
coverage from its own sources. A C++ harness other than the top level is
refused, because it has no coverage writer.

Each run leaves its log and results in ``build/coverage/runs/NAME/``, and its
counts in ``data<SEED>/``. The merged counts are in
``build/coverage/merged.dat``. For a listing of every source line with its
count, run ``verilator_coverage --annotate DIR --annotate-all
build/coverage/merged.dat``.

The target fails when any of the following holds:

* a listed run fails or has no result, or its results hold a line that cannot
  be read,
* a passing run left no counts, an empty data file or no log, or its log holds
  a cover point line that cannot be parsed,
* the merge tool is missing,
* the merge fails or its output cannot be parsed,
* an exclusion no longer matches the line it names,
* line or branch coverage of the whole design is below 90%,
* a cover point that the test plan requires is not reported by any run, or
  stays at zero over all of them.

The 90% applies to the whole design. The figures of each unit are printed to
show where tests are missing, and are not judged on their own.

How it is counted
-----------------

Verilator counts only the code that a build elaborates, so a generate branch
that no instance selects has no points and does not appear in the figures.
Its line points cover the statements of ``always`` blocks and functions, and
every arm of ``?:`` gives a point as well. Continuous assignments without
``?:`` and declarations have no points.

A line is counted once, however many instances of its module exist, and it
is covered when any point on it was reached in any instance. A branch is one
arm of an ``if`` (including the implicit ``else`` of an ``if`` without one),
one item of a ``case``, or one side of a ``?:``. Branches of different
instances are matched by file, line, kind and position on the line, so the
parameter variants of a module share their branches.

The top-level harness creates a new simulation context for every test
environment, and a context loses its counts when it is destroyed. The
coverage build therefore binds ``bzd_cov_writer`` into ``bzd_top``. Its final
block calls a C++ function that writes the counts of its own context to a
file named after the process and a sequence number. The writer fails the run
when ``BZD_COVERAGE_DIR`` is not set, so that no counts are lost silently.

Results
-------

The default list runs ``top_random`` on seeds 1 and 2, ``top_quiet``,
``top_directed``, ``top_errors``, ``top_registers``, ``top_modes``,
``top_reset``, ``top_races``, ``top_races16``, ``top_storm``, ``top_folds``,
``top_early_invack``, ``top_ecc``, ``top_ecc_recovery`` and ``top_ecc_random``
on seed 1, and the tracker testbench (``tracker_unit``) on seed 1. A longer
list that added ``top_compress``, ``top_murphi``, ``top_murphi_reset_mode``
and the four mode suites gave exactly the same figures before the ECC tests
joined, so those runs were left out to save time. The figures below were
measured with the default list, after the exclusions, with ``make coverage``.

========  ================  ======  ================  ========
Unit      Lines             Line %  Branches          Branch %
========  ================  ======  ================  ========
lib       41 of 41          100.0   22 of 22          100.0
dirarray  232 of 232        100.0   74 of 74          100.0
lookup    529 of 529        100.0   210 of 210        100.0
tracker   282 of 282        100.0   140 of 140        100.0
ingress   194 of 198        98.0    94 of 97          96.9
protocol  205 of 205        100.0   115 of 115        100.0
evict     204 of 204        100.0   61 of 62          98.4
csr       178 of 178        100.0   96 of 98          98.0
total     1,865 of 1,869    99.8    812 of 818        99.3
========  ================  ======  ================  ========

These figures come from the coverage stage of a clean ``.ci/run``. The lines
that no run of the list reaches are three lines of the message framer
(``bzd_ingress_framer.sv``, lines 148 to 150) and the turn bit of the error-log
merge in ``bzd_ingress.sv`` (line 167), which flips only when request in and
response in log a rejected message in the same cycle. The six branches that
no run takes are in the same framer lines and line 165, the merge (line 166),
``bzd_csr.sv`` (line 251), ``bzd_csr_errlog.sv`` (line 117) and
``bzd_evict_pacer.sv`` (line 73).

The packages, the interfaces, ``bzd_tracker`` and ``bzd_top`` hold only
declarations and wiring, so they have no points.

The cover points of the test plan, summed over the logs of the same runs,
are below. The first five come from the random runs, and the race cover
points also from the two storm loads of ``top_storm``. The directed cases
reported 31 cover points of their own and reached all of them.

================================================  =====  ====================
Cover point                                       Count  Required
================================================  =====  ====================
demotion                                          1,375  yes
fold                                              37     yes
region eviction                                   5,746  yes
CompAck first                                     325    yes
stale Put                                         394    yes
second sharer while its region is the victim      1,726  yes
PutM crossing a BackInv                           104    yes
PutM or PutE crossing a forward                   179    yes
merge target locked                               28     yes
fold 1 to 4 cycles before a lookup of the block   7      no
fold of a block left in EM by Invs                37     yes
demotion with the owner's Put in flight           158    yes
Upgrade crossing an Inv                           170    yes
two cores alternating stores in one region        897    yes
every way of a set locked                         9,479  yes
full 16-block region victim                       0      no, ``top_races16``
                                                         checks it directly
================================================  =====  ====================

Exclusions
----------

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one a line, with the
file, the line range, the kind (``line``, ``branch`` or ``all``), the text of
the first line as it reads now, and the reason. An exclusion whose first line
no longer holds that text fails the target, so that it is reviewed when the
code moves.

=============================  ==============================================================
Line                           Reason
=============================  ==============================================================
``bzd_csr_mode.sv``,           The default arm of the sequence state. Encodings 6 and 7 are
``default`` of ``next_state``  unused, and the state is reset synchronously and loaded only
                               with named states.
``bzd_csr_errlog.sv``,         The default arm of the interrupt class of a logged type. No
``default`` of ``class_of``    unit logs type 0, 14 or 15, and only valid records are
                               classed.
``bzd_evict.sv``,              The free-way arm of the victim choice. The lookup asks for a
``else if (has_free)``         victim only when no way is invalid, so ``has_free`` is never
                               set with ``ch_need``.
=============================  ==============================================================

What is not covered
-------------------

=====================================  ==============================================================
Code                                   Why it is not reached
=====================================  ==============================================================
``bzd_ingress_framer.sv`` lines        A message whose tracker field names no tracker. At the full
148-150                                size every value of the field is a tracker, so the branch
                                       exists only in reduced builds.
``bzd_ingress_framer.sv`` line 165     A malformed data message whose tail marker comes before its
(branch)                               last flit. The tests send no such message.
``bzd_ingress.sv`` lines 166-167       Request in and response in logging a rejected message in the
                                       same cycle, which flips the turn of the log merge.
``bzd_csr.sv`` line 230 and            A PACE of 0 or 1. The tests use the reset value and larger
``bzd_evict_pacer.sv`` line 73         intervals.
(branches)
``bzd_csr_errlog.sv`` line 117         Saturation of ERR_COUNT, which takes 2^32 logged events.
(branch)
``bzd_lookup_decide.sv`` line 270      A recovery short of spare trackers. The long regression of
(branch)                               ``top_ecc_random`` reaches it (seed 107 at cycle 4053), the
                                       coverage list does not.
=====================================  ==============================================================

The lookup testbench (``lookup_unit``) is not in the list. Added to it, it
reached one more branch (the scrub start of ``bzd_dirarray.sv`` line 220,
after a corrected error) at a cost of about six minutes of CPU time.

Cost
----

The default list takes about 10 minutes of CPU time in all, most of it in the
harness build. With ``make -j3`` on an 8-core machine where other builds kept
the load average near 17, the target took 7.2 minutes of wall-clock time: 6
minutes for the harness build with the tracker testbench built beside it,
then about a minute for the runs, of which ``top_races``, ``top_modes`` and
``top_directed`` are the longest at about half a minute each. The merge and
the report take about 10 seconds.

Without ``-j`` the harness build takes ``COVERAGE_BUILD_JOBS`` jobs, which is
``JOBS`` unless you set it. In ``make ci`` the target runs beside ``make
test`` rather than after it, so its builds cost CPU time but do not lengthen
the run unless they outlast the tests. It has not been timed on an idle
machine.

Every run of the list is also a run of ``make test``, with the same seed and
plusargs, so its counts could in principle come from the Verilator builds of
``make test``. Those builds are kept without coverage. With it, every
top-level run and every mutant run that builds the same harness would carry
the counting, and the coverage writer would need ``BZD_COVERAGE_DIR`` in each
of them. The coverage builds therefore remain separate.
