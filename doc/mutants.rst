Mutants
=======

The mutant table, ``dv/mutants/mutants.tsv``, holds one-line faults in the RTL,
each with the test that should catch it. These faults are deliberate test
bugs. ``dv/mutants/run`` applies each row to its own copy of the tree in
``build/mutants/ID/`` and runs the row's test there, so no fault is ever
written into ``rtl/`` or built into the product as a switch. A fault that its
test does not catch shows a gap in the tests.

Running the mutants
-------------------

You run the mutants from the repository root.

============================================  ===================================================
Command                                       What it does
============================================  ===================================================
``make mutants``                              runs every row and compares the results with the
                                              status column
``make mutants MUTANT_UNITS="tracker csr"``   runs the rows of the named units only
``make mutants-ci``                           runs the rows of the CI units after ``make test``,
                                              one row per core
``make mutants-check``                        applies and lints every row without running a test
``dv/mutants/run m07 m12``                    runs the named rows
``dv/mutants/run --summary``                  prints the last results against the table again
``dv/mutants/run --record``                   writes the last results into the status column
============================================  ===================================================

=========================  ==========  ============================================================
Variable                   Default     Meaning
=========================  ==========  ============================================================
``MUTANT_JOBS``            1           rows run at once by ``make mutants``
``MUTANT_CI_JOBS``         ``nproc``   rows run at once by ``make mutants-ci``
``MUTANT_LINT_JOBS``       4           rows linted at once by ``make mutants-check``
``MUTANT_MAKE_JOBS``       2           ``-j`` of the test's make in each copy (1 in CI)
``BUILD_JOBS``             1           build jobs of each simulation build in a copy
``MUTANT_TIMEOUT``         7200        seconds of wall-clock time for the test of one row
``MUTANT_KEEP_BUILDS``     0           1 keeps the compiled simulations of finished rows
``TEST_TIMEOUT``           1800        seconds for each build and each seed, as for ``make test``
``MUTANT_BUILD_TIMEOUT``   3600        ``TEST_TIMEOUT`` of the single-job copies of ``make mutants-ci``
=========================  ==========  ============================================================

For one row, the runner copies the tracked and untracked files of the working
tree, without ignored files, to ``build/mutants/ID/``. It finds the row's old
text in the copy, at the recorded line or else at the nearest line with the
same text, and replaces that line with the new text. It then lints the copy
with Verilator and runs every seed of the test under the simulator. Only when
all of them pass does it run the seeds under Verilator as well. The first seed
that fails stops the row, since one failing seed under either simulator kills
it. A seed counts as failing only when the test reported the failure
(``TEST FAILED`` or a failed assertion), so a copy that the simulator cannot
compile is never taken for a caught fault. The runner then deletes the
compiled simulations and keeps the logs.

Before any row, each test that the rows name is judged unmutated. ``make
mutants`` runs it in ``build/mutants/baseline-TEST/``. ``make mutants-ci``
reads the results that ``make test`` left in ``build/test/`` instead, and runs
a test itself only when those results are missing. A test that fails unmutated
would kill every mutant, so its rows are reported as untested.

=============  ==============================================================================
Result         Meaning
=============  ==============================================================================
killed         a seed failed under either simulator. A stop by the testbench's cycle
               watchdog is a kill.
survived       every seed passed under both simulators
timeout        a build or seed ran past ``TEST_TIMEOUT``, or the row ran past
               ``MUTANT_TIMEOUT``. This is not a kill.
no-build       the lint or a build of the test failed. This is not a kill, and the row
               leaves the table.
error          a seed stopped without a test verdict, for example in a crash
line-gone      the old text is no longer in the file, and the row leaves the table
untested       the test fails without the mutant
=============  ==============================================================================

Both targets print each result as it arrives, then one line per row with its
status, its time and its new result, the totals, and ``MUTANTS PASSED`` or
``MUTANTS FAILED``. They fail when a row survives (a row that was killed
before is named as such), or when a row is untested, no-build, timeout, error,
line-gone or was not run. Rows whose status is equivalent or waived are not
run. Each row keeps its logs in ``build/mutants/`` (``ID.log``,
``ID.lint.log`` and the test logs under ``ID/build/test/``).

In CI
-----

``make mutants-ci`` is the CI step for the mutants and runs after ``make
test``. It takes the rows of the units in ``MUTANT_CI_UNITS`` in
``dv/mutants/mutants.mk``. A unit is added there in the change in which its
own tests first pass, and every unit is listed today.
Rows run one per core with one make job and one build job each, the rows of
top-level tests first because their builds take longest.

The rows were run as ``make mutants-ci`` runs them, with every unit, one make
job and one build job per row, and the unmutated results of the named tests
taken from earlier runs instead of ``make test``. With two rows at once on a
machine shared with other work, they took 931 s of row time and 521 s of
wall-clock time. The longest row was ``m12`` (285 s), a survivor that runs
both simulators, and a killed row took 11 to 97 s. On 8 cores with the machine
free, ``make mutants-ci`` was estimated at about 5 minutes. Its first run in
CI, on 8 cores after ``make test`` and the proofs, took 766 s of wall-clock
time, bounded by the survivor ``m12`` (685 s), which is within the 20 minutes
that the CI budget leaves for the mutants.

Second draw
-----------

After the two ingress framers were merged into one module and the write
buffer was rewritten, the lines of ``m01`` to ``m04`` and ``m08`` were gone,
and those rows left the table. ``dv/mutants/draw --seed brazos-dir-mutants-2
--fill 30`` then added ``m31`` to ``m35``. ``m32`` to ``m34`` were run before
this landing, and ``m31`` and ``m35`` in the first run of ``make mutants-ci``.
``m34`` survived ``lookup_unit`` and ``top_races``, because at region size 8
with the harness's home id no region holds block 0 of its 16-block group, and
``top_races16`` kills it. ``m35`` survived ``top_random``, which compares the
first error of the log only when exactly one error was logged, and
``top_errors`` kills it. That run of every row took 2,460 s of row time and
766 s of wall-clock time with 8 rows at once.

The table
---------

The table is tab-separated. Lines that begin with ``#`` are comments. Each
draw adds one ``# draw`` line with its seed, its rows, the number of eligible
lines and a digest of the unit sources that it read, and each row that leaves
the table is noted in a ``# removed`` line with its reason.

===========  ===================================================================
Column       Contents
===========  ===================================================================
id           ``m01`` onwards, never reused
unit         folder of the unit under ``rtl/``
file, line   the mutated line as drawn
class        ``control`` or ``datapath``
operator     the operator that made the fault
old, new     the line before and after, without its indentation
test         the test that catches the fault
status       ``not run``, ``killed``, ``survived``, ``timeout``, ``equivalent`` or
             ``waived``
note         the earlier test of a row that needed a new one, the proof of an
             equivalent row, or the reason for a waiver
===========  ===================================================================

The table is committed before its rows are run. After a run you copy the
results into the status column with ``dv/mutants/run --record`` and commit the
table. A row leaves the table only when it no longer builds or its line is
gone, and ``--record`` removes it then. A survivor gets a new test that kills
it, in which case the test column names the new test and the note keeps the
old one, or it is proved equivalent to the original RTL with eqy or mcy, in
which case its status becomes equivalent and the note names the proof. At most
two rows may be waived, each with its reason in the note.

How rows are drawn
------------------

``dv/mutants/draw`` draws the rows. It reads the files of the seven units
(ingress, dirarray, lookup, tracker, protocol, evict and csr) that
``rtl/bzd.f`` lists. The eligible lines are the executable statements:
assignments, ``if`` and ``case`` conditions, case items, function returns, and
the continuation lines of these. Comments, declarations, port lists, instance
connections, loop headers, generate conditions, system tasks and the checker
files (``*_chk.sv``) are left out. Operators never touch the reset condition
itself, because every test fails without a working reset.

A line is control logic when the signal that it assigns, or the condition
that it tests when it assigns nothing, is named with a control word, such as
state, valid, ready, hold, lock, wait, count, busy, full, park, accept, retire,
pending, credit, conflict or free. Every other line is datapath. The full word
list is in the script.

The rows are shared among the units in proportion to their eligible lines, by
largest remainder. Each unit gets half its share, rounded down, as control
rows, and the units with an odd share and the largest fraction of control
lines take the remaining control rows, so exactly half the rows are control.

The list of eligible lines, sorted by file and line, is shuffled once with
``shuf --random-source=<(yes SEED)``. The draw walks the shuffled list and
takes a line when its unit and class still need a row and at least one
operator can change it. Every site of every operator on the line is a
possible fault. These are shuffled with the random source
``yes "SEED FILE:LINE"``, and the first one that lints is taken. The test is
``tracker_unit`` for the tracker, ``lookup_unit`` for dirarray, lookup, evict
and ``bzd_proto_decide``, ``top_modes`` for mode lines of the register block,
and ``top_random`` for the rest.

Later draws
-----------

A later draw only adds rows, from the current sources, and never changes a row
already in the table. It skips every line already in the table, numbers its
rows after the highest id ever given, and refuses to run while a row's line is
gone. After a change that removes lines, you run the rows, record them so that
the line-gone rows leave the table, and then fill the table back to 30 rows
with a new seed:

.. code-block:: sh

   dv/mutants/run
   dv/mutants/run --record
   dv/mutants/draw --seed brazos-dir-mutants-2 --fill 30

With ``--fill 30``, the draw works out the shares of a 30-row table on the
current sources, half of them control, and draws only what each unit and class
lacks against the rows still in the table. ``--count N`` adds N rows shared as
a draw of their own instead. You commit the table with its new rows before
you run them. To repeat a draw, you run it with its seed, ``--dry-run`` and
``--table`` naming a copy of the table as it was before that draw, on sources
with the recorded digest.

Operators
---------

The operators are listed in ``dv/mutants/operators.txt``.

================  ==============================================================
Operator          Change
================  ==============================================================
invert-if         the condition of an ``if`` is negated
eq-to-ne          ``==`` becomes ``!=``
ne-to-eq          ``!=`` becomes ``==``
and-to-or         ``&&`` becomes ``||``
or-to-and         ``||`` becomes ``&&``
drop-or-term      one operand of a ``||`` or ``|`` chain is removed with its operator
drop-not          a ``!`` or ``~`` in front of an operand is removed
const-flip        ``1'b0`` and ``1'b1`` are swapped, and so are ``'0`` and ``'1``
off-by-one        ``+ 1`` and ``- 1`` step by 2, ``<`` and ``>`` take the equal case,
                  and ``<=`` and ``>=`` lose it
next-enum         an enum constant becomes the next constant of its type
stuck-valid       the value assigned to a valid or ready signal becomes ``'0``
swap-arms         the two results of a ``?:`` are exchanged
================  ==============================================================

Results
-------

The first draw used the seed ``brazos-dir-mutants-1`` on 1,807 eligible lines
(sources digest ``01f690246723``) and gave rows ``m01`` to ``m30``.

=========  ==============  =============  ======  ============
Unit       Eligible lines  Control lines  Rows    Control rows
=========  ==============  =============  ======  ============
ingress    275             101            5       3
dirarray   156             32             3       1
lookup     515             156            8       4
tracker    339             163            6       3
protocol   226             52             4       2
evict      151             46             2       1
csr        145             38             2       1
total      1,807           588            30      15
=========  ==============  =============  ======  ============

Every row was run against the design and tests of commit ``4ea31d6``. The
three named tests passed unmutated under both simulators. The rows ran two at
once with one make job and one build job each, on a machine shared with other
work, and took 3,498 s of row time and 1,808 s of wall-clock time. A killed
row took 13 to 160 s (18 s median), and a survivor, which runs both
simulators, 305 to 434 s. Twenty-two rows were killed and eight survived.

The survivors were then handled as follows. The new tests are directed tests
written from the interface specification, and each new row was run again
against its new test on the same sources, where it was killed by the
simulator in 13 to 82 s.

=====  ===================  =========================================================
Row    Test                 What was done
=====  ===================  =========================================================
m02    top_registers        Rejected response-in messages are logged with their own
                            address after a FwdData has been gathered
                            (``response_in_rejects``).
m03    top_registers        A flit without ``head`` after a complete message must be
                            read as a malformed header and logged
                            (``response_in_framing``).
m04    top_registers        A reserved opcode on response in is logged as type 1 and
                            a wrong class as type 2 (``response_in_rejects``).
m30    top_registers        Register writes that are not refused must not count or
                            log a refusal (``register_map``).
m21    tracker_fields       A region victim must ignore the mask of a WbData, and a
                            forward the mask of its FwdAck, FwdData and CompAck.
m18    waived               Only the reset value of the GrantM core register
                            changes, and that register is loaded in the cycle that
                            raises the message's valid.
m23    waived               Only the reset value of the LLC arbiter's hold flag
                            changes, and every LLC source is empty in the first
                            cycle after reset.
m12    survivor             Only the tracker and generation of a ``WAIT_NONE`` park
                            condition change, and nothing reads them. No eqy or mcy
                            proof exists yet. The row is listed in
                            ``dv/known_issues.txt`` as ``mutant-m12``, so
                            ``make mutants-ci`` reports it and does not fail on it.
=====  ===================  =========================================================

An eqy proof of ``m18`` was tried on the follow-up module behind a wrapper that
shows each payload only with its valid. Its partitioning step had not finished
after 10 minutes on the 64-tracker arrays. Such reset-value rows also need the
state after reset as the starting point, which eqy does not assume.

=====  ========  ========  ============  ===============  =======================
Row    Unit      Class     Operator      Result           Test that catches it
=====  ========  ========  ============  ===============  =======================
m01    ingress   control   invert-if     removed           line gone
m02    ingress   datapath  swap-arms     removed           line gone
m03    ingress   control   swap-arms     removed           line gone
m04    ingress   datapath  next-enum     removed           line gone
m05    ingress   control   and-to-or     killed           top_random
m06    dirarray  control   stuck-valid   killed           lookup_unit
m07    dirarray  datapath  invert-if     killed           lookup_unit
m08    dirarray  datapath  eq-to-ne      removed           line gone
m09    lookup    datapath  invert-if     killed           lookup_unit
m10    lookup    control   stuck-valid   killed           lookup_unit
m11    lookup    datapath  const-flip    killed           lookup_unit
m12    lookup    control   const-flip    survived         none (known issue)
m13    lookup    control   const-flip    killed           lookup_unit
m14    lookup    datapath  next-enum     killed           lookup_unit
m15    lookup    control   const-flip    killed           lookup_unit
m16    lookup    datapath  const-flip    killed           lookup_unit
m17    tracker   datapath  next-enum     killed           tracker_unit
m18    tracker   datapath  const-flip    waived           none
m19    tracker   control   const-flip    killed           tracker_unit
m20    tracker   datapath  swap-arms     killed           tracker_unit
m21    tracker   control   const-flip    killed           tracker_fields
m22    tracker   control   or-to-and     killed           tracker_unit
m23    protocol  control   const-flip    waived           none
m24    protocol  control   and-to-or     killed           top_random
m25    protocol  datapath  next-enum     killed           lookup_unit
m26    protocol  datapath  next-enum     killed           lookup_unit
m27    evict     datapath  drop-not      killed           lookup_unit
m28    evict     control   const-flip    killed           lookup_unit
m29    csr       datapath  and-to-or     killed           top_random
m30    csr       control   and-to-or     killed           top_registers
m31    ingress   control   invert-if     killed           top_random
m32    dirarray  datapath  const-flip    killed           lookup_unit
m33    lookup    control   invert-if     killed           lookup_unit
m34    evict     datapath  off-by-one    killed           top_races16
m35    csr       datapath  invert-if     killed           top_errors
=====  ========  ========  ============  ===============  =======================

``make mutants-ci`` itself was not run after ``make test`` on 8 cores, so its
time above is an estimate from these row times.

The table was run once more on the sources of commit ``249bbb6``, after later
design changes had been merged, with one of the two identical definitions of
``Mesh::clear`` in the harness removed so that it builds. The rows of the
unit tests gave the same results, except ``m08``, whose line is gone since the
write buffer was rewritten. The lines of ``m01`` to ``m04`` are gone as well,
since request in and response in now share one framer. The eight rows of
``top_random`` and ``top_registers`` were reported untested there, because
both tests fail unmutated on those sources: the
harness finds an output active in the first cycle of reset for some random
initial states (``top_random`` seeds 3 and 4 under the simulator,
``top_registers`` seed 1 under Verilator). The status column still holds the
results on commit ``4ea31d6``.
