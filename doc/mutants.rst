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
``make mutants-check``                        applies and lints every row without running a test
``dv/mutants/run m07 m12``                    runs the named rows
``dv/mutants/run --summary``                  prints the last results against the table again
``dv/mutants/run --record``                   writes the last results into the status column
============================================  ===================================================

=====================  ========  ==============================================================
Variable               Default   Meaning
=====================  ========  ==============================================================
``MUTANT_JOBS``        1         rows run at once
``MUTANT_LINT_JOBS``   4         rows linted at once by ``make mutants-check``
``MUTANT_MAKE_JOBS``   2         ``-j`` of the test's make in each copy
``MUTANT_TIMEOUT``     7200      seconds of wall-clock time for the test of one row
``TEST_TIMEOUT``       900       seconds for each build and each seed, as for ``make test``
=====================  ========  ==============================================================

For one row, the runner copies the tracked and untracked files of the working
tree, without ignored files, to ``build/mutants/ID/``. It finds the row's old
text in the copy, at the recorded line or else at the nearest line with the
same text, and replaces that line with the new text. It then lints the copy
with Verilator and runs ``make test-TEST`` in it, which runs every seed of the
test under both simulators.

Before any row, each test that the rows name runs once unmutated in
``build/mutants/baseline-TEST/``. A test that fails there would kill every
mutant, so its rows are reported as untested and the target fails.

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
line-gone      the old text is no longer in the file, and the row leaves the table
untested       the test fails without the mutant
=============  ==============================================================================

``make mutants`` prints each result as it arrives and then one line per row
with its status and its new result. It fails when a row whose status is killed
is not killed now, or when a row could not run. Rows whose status is
equivalent or waived are not run. Each row keeps its logs in
``build/mutants/`` (``ID.log``, ``ID.lint.log`` and the test logs under
``ID/build/test/``).

The table
---------

The table is tab-separated. Lines that begin with ``#`` are comments, and each
draw adds one ``# draw`` line with its seed, its rows, the number of eligible
lines and a digest of the unit sources that it read.

===========  ===================================================================
Column       Contents
===========  ===================================================================
id           ``m01`` onwards, never reused
unit         folder of the unit under ``rtl/``
file, line   the mutated line as drawn
class        ``control`` or ``datapath``
operator     the operator that made the fault
old, new     the line before and after, without its indentation
test         the test that should catch the fault
status       ``not run``, ``killed``, ``survived``, ``timeout``, ``equivalent`` or
             ``waived``
note         the proof of an equivalent row, or the reason for a waiver
===========  ===================================================================

The table is committed before its rows are run. After a run you copy the
results into the status column with ``dv/mutants/run --record`` and commit the
table. A row leaves the table only when it no longer builds or its line is
gone. A survivor gets a new test that kills it, or is proved equivalent to the
original RTL with eqy or mcy, in which case its status becomes equivalent and
the note names the proof. At most two rows may be waived, each with its reason
in the note.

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

A later draw only adds rows. You run it with a new seed and the number of
rows, for example ``dv/mutants/draw --seed brazos-dir-mutants-2 --count 4``.
It skips every line already in the table and numbers its rows after the last
id. To repeat a draw, you run it with its seed, ``--dry-run`` and ``--table``
naming an empty file, on sources with the recorded digest.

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
(sources digest ``01f690246723``) and gave rows ``m01`` to ``m30``. Every row
applies to a copy of the tree and passes the lint. No row has been run against
its test yet, so every status reads not run.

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

Fifteen rows name ``lookup_unit``, six ``tracker_unit`` and nine
``top_random``.
