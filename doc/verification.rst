Verification
============

Every test is self-checking and runs under the simulator and under Verilator,
from the same testbench. Under the simulator a SystemVerilog testbench runs
twice for each seed, first in four states from unknown values and then in two
states from a random start drawn from the seed, and both runs must pass.
Verilator runs two-state logic from random values (``+verilator+rand+reset+2``).
The C++ harnesses are built by both tools in two states and start from random
values drawn from the seed. The simulator and its commands are described in
``tools/README.rst``.

Running the tests
-----------------

You run everything from the repository root.

====================  ==========================================================
Command               What it does
====================  ==========================================================
``make ci``           every CI stage as CI runs them, side by side, with the time
                      of each (see `CI stages`_)
``make lint``         Verilator ``-Wall`` and slang on the design, the design with
                      its checkers, and each library build
``make elab``         synthesis lint of the design and each library build, which
                      refuses latches, combinational loops, undriven and multiply
                      driven nets
``make test``         every test under both simulators, ending with the line
                      ``N passed, N failed``
``make test-NAME``    one test under both simulators
``make list-tests``   the names of all tests
``make model``        the Murphi models in ``dv/formal/murphi``, outside CI
``make synth``        synthesis of ``bzd_top`` at the slow corner
``make gls``          the gate-level tests of the netlist of ``make synth``,
                      outside CI
``make clean``        removes ``build/``
====================  ==========================================================

``make -j`` runs tests in parallel. ``SEEDS="1 2 3"`` replaces the seeds of
every test, and ``TEST_TIMEOUT`` (in seconds, 1,800 by default) limits each
build and run. The exit status is not zero when any test fails, and a test
that does not build counts as failed.

Each run leaves its logs in ``build/test/NAME/sim/`` and
``build/test/NAME/verilator/`` (``build.log`` and ``seedN.log``). The progress
line of every seed names its log.

Adding a test
-------------

Each folder under ``dv/`` or ``dv/unit/`` that has tests holds a
``tests.mk``. The Makefile reads all of them, so you add a test by adding
lines to the ``tests.mk`` of your folder, or by creating one.

========================  ===========================================================
Variable                  Meaning
========================  ===========================================================
``TESTS += NAME``         declares the test. Names must be unique, so begin them
                          with the unit (``tracker_retry``).
``NAME_TOP``              the testbench module, or for a C++ harness the Verilated
                          top module
``NAME_SOURCES``          SystemVerilog files and ``-f`` lists, with paths from the
                          repository root, in compile order
``NAME_CPP``              C++ harness files. A test that sets it is built as a
                          harness and gets no timing support.
``NAME_FLAGS``            options for both compilers, such as ``-GDEPTH=8``,
                          ``-DNAME`` or ``-Idv/model``
``NAME_VERILATOR_FLAGS``  options for the Verilator build alone, such as
                          ``--unroll-count 8``
``NAME_ARGS``             plusargs for the run, such as ``+cycles=20000``
``NAME_SEEDS``            the seeds to run (``1`` when unset)
========================  ===========================================================

The seed reaches the testbench through the simulator's own seed, so
``$urandom`` and ``randomize()`` follow it. A C++ harness reads
``+verilator+seed+N`` from its command line, which both builds pass.

A run passes when it exits with status 0, prints a line that begins with
``TEST PASSED`` and prints no ``TEST FAILED``. A testbench must therefore count
its checks, report its errors with ``$error`` and print ``TEST PASSED`` only
when the count of errors is zero and its coverage checks (for example that a
full FIFO was seen) hold. A test that ends without that line fails, so a test
that stops early cannot pass by accident.

A design file list for a top-level test is given as
``-f rtl/bzd_sim.f -f rtl/bzd.f -f rtl/bzd_chk.f`` in ``NAME_SOURCES``, so
that the macro models and the bound checkers are compiled with the design.
Assertions are on in both simulators.

CI stages
---------

``make ci`` runs six stages: ``lint``, ``elab``, ``test``, ``coverage``,
``formal-ci`` and ``mutants-ci``. The first five do not depend on each other,
so they start together and share the job slots of ``make -j``. The mutant
runs judge each test from the results that ``make test`` left, so
``mutants-ci`` starts when ``test`` ends. The proofs run ``CI_FORMAL_JOBS``
(3) at a time beside the tests.

Each stage writes its whole output to ``build/ci/STAGE.log`` and its verdict,
start time and length to ``build/ci/STAGE.result``. On the console every line
of a stage begins with its name in brackets, and a ``STAGE`` line reports its
end. A failed stage does not stop the others. ``make ci`` ends with a table of
every stage, with its result and its start, end and length in seconds from
the start of the run, and it fails when any stage failed or left no result.

Compiler cache
^^^^^^^^^^^^^^

Verilator builds compile their C++ through ccache when it is installed, and
``.ci/run`` installs it from Debian's packages. The cache is kept in
``build/ccache`` (``CCACHE_DIR``), not in your home folder. ccache keys every
object on the compiler, its options and the contents of the source file and
of every header that it reads, so a changed source or header is always
compiled again and never links a stale object. The cache saves the runtime
library of every Verilator build and the second build of a testbench that
two tests share (``lookup_unit`` and ``lookup_recover``, ``tracker_unit`` and
``tracker_fields``). Paths under the repository are hashed as relative ones,
so the mutant copies in the build folder use the same cache. The simulator's
own builds do not use it. ``make ci`` prints the cache statistics before its
stage table. When ``lookup_recover`` was built after ``lookup_unit`` with the
same cache, all 13 of its compiler calls were cache hits.

Stage times
^^^^^^^^^^^

A clean ``.ci/run`` (a fresh clone, an empty home folder and an empty
compiler cache, on 8 cores, with one two-job test build of the harness beside
it) took 718 seconds, of which ``make ci`` took 714. Its stage table was:

============  ======  =====  =====  =======
Stage         Result  Start  End    Seconds
============  ======  =====  =====  =======
lint          PASS    0      73     73
elab          PASS    0      2      2
test          PASS    0      630    630
coverage      PASS    0      383    383
formal-ci     PASS    0      618    618
mutants-ci    PASS    630    714    84
============  ======  =====  =====  =======

``make test`` gave 146 passed and 0 failed, with the two runs of
``top_throughput_bank`` failing as its listed known issue, ``formal-ci`` passed every proof
and caught every planted fault with three runs at a time, and ``mutants-ci``
killed all 30 rows, each on the first simulator seed of its test. The proofs
now set the length of the run. The same CI with the stages one after another
had taken 2,568 seconds before the compiler cache, the lookup testbench
rework and the side-by-side stages.

Verilator build of the lookup testbench
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The initial block of the lookup testbench, which runs its cases, becomes one
C++ coroutine that Verilator cannot split. Verilator copies into it every task
and function that the block calls, at every call, unless the task or function
is marked ``/*verilator no_inline_task*/``. With the default options and every
helper copied in, the coroutine had about 184,000 lines, and its file alone
set the length of the build.

The small helpers that the cases call most often are therefore kept out of
line, so each is compiled once:

* ``region_block_addr``, ``serial_req``, ``first_decision``,
  ``last_decision`` and ``recovery_decision`` in the board package, which
  take everything they read as arguments;
* ``check``, ``req_text``, ``block_addr`` and ``make_req`` in the testbench;
* ``push_request``, ``send``, ``wait_quiet``, ``settle``, ``send_pair``,
  ``fill_set``, ``lock_regions`` and ``build_lost_set`` in the cases.

The helpers of the testbench module read its state (``board``, ``cycle``,
``clk`` and the request queue), and Verilator refuses such a helper out of
line (IMPURE) unless the warning is waived. The waiver is safe for these
helpers because the only testbench variables that they write, the request
queue and the request count, are read only by the testbench's own processes
and never by logic that Verilator orders. Tasks that drive the unit's inputs
or raise the read-back and fault events (``reset_into_mode``, ``lose_entry``
and ``dump_compare``, for example) stay inlined. If you add a helper out of
line, keep to the same rule.

The lookup testbench builds under Verilator with the options below
(``NAME_VERILATOR_FLAGS``), which the simulator does not see. The hot code is
compiled at Verilator's default, -Os.

=====================================  ==================================================
Option                                 Effect
=====================================  ==================================================
``--unroll-count 8``                   loops of more than 8 passes stay rolled
``--output-split 5000``,               smaller files and functions, so the rest of the
``--output-split-cfuncs 5000``         model builds on every job
``-Wno-IMPURE``                        lets the helpers above stay out of line
=====================================  ==================================================

The builds below were measured on the 8-core machine while other work kept
the load average between 28 and 57, so the wall-clock times depend mostly on
that load. The CPU time counts Verilator and every compiler process. The
last three builds ran with 2 jobs and no hits in the compiler cache. The run
times are the CPU time that the simulation reported for seed 1 of
``lookup_unit`` and ``lookup_recover``, and a dash marks one not measured.

=========================================  =========  ==========  =========  =======  =======
Lookup testbench build                     Coroutine  Wall-clock  Build CPU  Unit     Recover
                                           lines      time        time       seed 1   seed 1
=========================================  =========  ==========  =========  =======  =======
default options, last clean CI (2 jobs)    184,000    747 s       --         --       --
default options (4 jobs)                   184,000    5,299 s     1,114 s    27 s     --
unroll and split, -O0, helpers inlined     92,000     850 s       141 s      198 s    --
address and decision helpers apart, -O1    48,800     450 s       395 s      34.4 s   --
every helper above apart, -O1              16,100     150 s       153 s      33.4 s   9.3 s
every helper above apart, -Os              16,100     141 s       156 s      30.0 s   7.5 s
=========================================  =========  ==========  =========  =======  =======

The last row is the one in use. Every seed 1 run passed, and the runs on
the last three builds printed the same lines and the same count of checks (1,228,345 for ``lookup_unit`` and 155,328 for
``lookup_recover``). Every seed of both tests then passed under both
simulators. Under Verilator the three seeds of ``lookup_unit`` took 32.7,
32.0 and 33.3 seconds of CPU time and the two of ``lookup_recover`` 8.9 and
8.1 seconds. For the three seeds of ``lookup_unit``, the build and runs take
about 1,195 seconds of CPU time with the default options, about 735 seconds
with unroll and split at -O0, and about 254 seconds now. The same
saving applies to every mutant run of ``lookup_unit``, since each builds the
testbench anew.

The tracker testbench has the same shape (one coroutine of about 80,000
lines) and keeps the default options. With unroll and split at -O0 its Verilator
run alone took about 6.6 minutes of CPU time, against about half a minute
for its coverage build with the default options, and its build was not
finished when it was stopped, so the options were not adopted for it.

Unit testbenches
----------------

Tracker
^^^^^^^

``dv/unit/tracker`` tests ``bzd_tracker`` on its own. The testbench plays the
lookup on the search side, response in on the acknowledgement side and the
egress on the follow-up side, where ``ready`` is random. A reference model of
the trackers and the retry queue (``bzd_tracker_ref.sv``), written from the
interface specification and the tracker notes, runs one cycle behind the unit
and compares every output: pool offers, search results at S3, ``accept``,
follow-ups, retry issue order, ``rq_free``, ``rq_hold_new``, and the rejected
events and log records. The model learns which tracker retired from
``free_count`` and the allocations, and it checks that every allocation
retires exactly once and that its count reaches zero at most once.

The test ``tracker_unit`` runs the directed cases, resets the unit, and then
runs constrained random traffic in six phases (short acknowledgements, long
ones, a reset in mid-traffic with an acknowledgement in the first cycle after
it, one hot set, 3% hostile acknowledgements with a slow follow-up sink, and
tracker pressure with long acknowledgements and most requests needing a way).
The testbench runs the real pacer against the unit's recovery hold, and
random traffic starts recoveries in slot 0 over whatever locks are active,
except in the hot-set and pressure phases. Half of its region recoveries leave
random blocks out of the mask, as when other entries track them.
``+test=directed`` or ``+test=random`` runs one half, ``+cycles=N`` sets the
random length and ``+verbose`` prints every model event.

================================= ==================================================
Directed case                     What must happen
================================= ==================================================
CompAck before FwdAck             both accepted, a second CompAck rejected,
                                  retirement only after the FwdAck
FwdAck with and without data      ReadSend with the forward's grant only for
                                  ``data_sent`` 0
Inv follow-ups, random ready      ReadSend M or GrantM only after the last InvAck,
                                  held until taken
acknowledgements never asked for  rejected, counted and logged (type 6)
duplicate InvAck after reuse      the old generation is rejected and the new use
                                  still waits for that core
region and block victims          region acks only from the owner and only for
                                  pending blocks
recovery at every region size     one BackInv per core with the block or region
                                  mask, the first no sooner than 512 cycles after
                                  the allocation, WbData of several blocks of the
                                  mask from one core, retirement after the 128th
                                  InvAck and not the 127th
recovery hold                     no BackInv while an older request, region
                                  victim or recovery locks one of its blocks, no
                                  hold behind a younger victim
recovery with a reduced mask      the BackInvs and the InvAck carry the reduced
                                  mask, WbData accepted for blocks of the mask
                                  (again for a block already written back) and
                                  rejected, counted and logged for region blocks
                                  left out of it
early answers of a request        an InvAck, FwdAck or FwdData before its snoop
                                  report is rejected, the real one accepted
answers marked early              rejected, counted and logged for a request, a
                                  forward, block victims in EM and S and a region
                                  victim although the tracker awaits them, the
                                  real answer accepted after, and a block
                                  victim's InvAck that does not echo the mask of
                                  its snoop rejected
park behind a retiring tracker    issued within a few cycles, never lost, for
                                  parks 0 to 4 cycles after the CompAck
wake by tracker, set and free     no early wake, ``rq_hold_new`` while the oldest
                                  entry waits for trackers
oldest first                      ready entries issue in age order
re-park into a full queue         no free entry needed, ages kept
search timing                     allocations seen from the S2 cycle on, retiring
                                  trackers still reported
================================= ==================================================

The specification gives no cycle for some steps, so the model accepts the
following bounds.

=============================================== =========
Step                                            Bound
=============================================== =========
last message to retirement                      4 cycles
retirement to the woken entry on ``rq_valid``   1 to 2 cycles
rejection to its event and log record           3 cycles
count at zero to the follow-up offered          8 cycles
=============================================== =========

Lookup and array
^^^^^^^^^^^^^^^^

``dv/unit/lookup`` tests ``bzd_lookup`` with ``bzd_dirarray``, ``bzd_evict``
and ``bzd_proto_decide`` and the real macro models. The testbench replaces the
tracker unit with its own stand-in, which answers searches from its records of
allocations and parks and retires trackers after a random time or when a case
says so. The egress is a sink with full free counts, and a request source
offers requests at chosen cycles.

A reference directory (``bzd_lookup_ref.sv``) applies every decided request
atomically in the order of the decision trace, with the victim that the trace
names. For each lookup in S5 the testbench checks:

* the trace four cycles after the issue, with the same request,
* that no lookup is decided while a tracker holds its block or region, ahead
  of an older retry entry for its region, or out of arrival order for its
  block,
* the classification, stale and demotion flags, snoops, response, LLC command,
  dropped buffer and both tracker allocations against the reference,
* that a victim is taken only from a full set, is neither locked nor touched,
  and folds whenever a fold is allowed,
* the set's entries after the write record against the reference,
* paced BackInvs of region victims (owner, pending block, interval) and the
  lookup's event counts and stale log records,
* the issue holds on retry entries, ``rq_hold_new`` and write slots.

At the end of each part the testbench waits for the write buffers to drain,
reads all 16,384 entries from the macros and compares them with the reference,
then sends a GetM from core 127 for every tracked block, which reveals each
block's state through the pipeline, and reads the macros again.

The test ``lookup_unit`` runs the hazard cases at region size 8, random
traffic in four phases (short trackers, long trackers that run the pool dry,
one hot set, short trackers), cuts further traffic with a reset, and runs
random traffic again in plain sparse mode with hashing and lazy merge off.
``+test=hazards`` or ``+test=random`` runs one part and ``+requests=N`` sets
the random length.

================================= ==================================================
Hazard case (gaps 1 to 4)         What must happen
================================= ==================================================
extension then Put                the Put sees the extended region entry
two misses to one set             different invalid ways
GetM then GetS of one block       the GetS parks on the GetM's tracker
fold then lookup                  the lookup finds the folded block (R) after the
                                  fold, and the fold sends nothing
miss then miss in a locked set    the second miss never evicts the first one's way
================================= ==================================================

The test ``lookup_recover`` runs the same testbench on lost entries, which it
makes by flipping bits in the macro models: lost bodies of block and region
entries found by a request, a Put and a flush step, four and two lost ways of
one set taken lowest first at gaps 1 and 2, a recovery with no spare tracker,
a lost key with a hard fault and a corrected way beside it, a way locked by a
tracker, and a PutM or GetS one to four cycles behind a recovery. Its own
testbench ties the recovery hold low, so the hold is tested in
``tracker_unit`` and at the top level. The testbench counts the lookups that
read a lost key and a lost body in one set, and at the end of the part the
array must have flagged a second error with exactly that many lost key
records and with no other record.

The rates below were measured on the simulator with seed 1.

============================================== ===================
Stream                                         Result
============================================== ===================
32 conflict-free lookups to one set            1.00 per cycle
48 lookups to different sets of one bank       0.60 per cycle
24 lookups beside 30 parked retry entries      58 cycles
============================================== ===================

Reference model
---------------

``dv/model/bzd_ref_model.cpp`` is a transaction-level model of one slice,
written from the interface specification alone. It keeps the directory record
of every block (I, S, EM or R), the block and region entries of every set, the
requests that request in accepted and that are not yet decided, and one
transaction for every tracker that the slice must hold, with the targets it
still awaits and its CompAck. It has no ways, no pipeline timing and no
pseudo-LRU order.

The slice may order the decisions of different blocks freely and chooses its
own victims, so the model takes both from the decision trace. For every
decision it computes the outcome itself from its own record: the messages on
snoop out and response out with every header field, the LLC commands, the new
record of the block and its set, the eviction or fold of the victim, and the
counters and error log. It checks the trace's set, classification, stale and
demotion flags against its own, and it checks that the victim is legal. A
victim must be a valid entry of the set that tracks no block of an active
request and that the decision does not change, and a decision may take one
only when its new entry does not fit in the set. A foldable block victim must
be folded unless the owner's region entry is locked.

A transaction learns its tracker id and generation from its first outbound
message. Every later message of the transaction must carry the same pair, and
a new use of a tracker must carry the previous generation plus one. An
acknowledgement is accepted exactly when the specification accepts it, so the
model predicts every follow-up and every rejection.

The specification leaves a few choices to the slice. The model accepts
either outcome in these cases.

======================================= ==============================================
Case                                    What the model accepts
======================================= ==============================================
GetS or GetM on R{o} that clears o's    an eviction when the set held 16 entries before
last bit and needs a new entry          the decision, or none
fold target touched by an active        fold or eviction
request, or whose last transaction
retired within 16 cycles
======================================= ==============================================

Mode sequence
^^^^^^^^^^^^^

The model follows the mode sequence of the specification. It accepts a MODE
write only while the slice runs normally with a legal region size, and counts
and logs every other write as refused (type 13, source 0, address 0). From an
accepted write on, MODE reads the pending mode and the model keeps deciding
under the applied one. The drain ends when every accepted request is decided
and every transaction has retired. At that moment the model evicts every entry
of every set, exactly as it evicts a victim, and expects the Flush. It
therefore accepts the messages of the flush walk in any order, as the
specification allows, and holds each region victim to its PACE interval. When
the trace reports a flush step, the step must name an entry that the model
still expects the walk to evict, in a set no lower than the previous step, and
must not fold.

The Flush must carry zero in every field except its opcode, and it must come
after the last acknowledgement of the flush and after every Write. The model
reports flushed only once FlushDone has reached the slice, and from then on a
commit applies the pending mode. A commit at any other time changes nothing. A
request that request in accepts after the drain has ended and before the
commit is an error. Requests accepted after the commit are checked against
the new mapping.

Request in may still accept the head of a new message in the first three
cycles after the MODE write, because the specification gives no cycle for the
stop.
A message whose head was accepted earlier is received to its tail, and the
model does not start the flush while such a message is open.

Uncorrectable errors
^^^^^^^^^^^^^^^^^^^^

The harness tells the model of every fault that it injects. A lookup of the
set issued after the injection must then recover the lowest lost body and
invalidate the lowest lost key, both in one decision when the set holds both.
An entry whose key copies a lookup reads as lost is marked in the model. It
matches no request, it is never a legal victim and it still fills its way, so
the decision that invalidates it must take a victim when its new entry does
not fit beside it. The entry is removed once that decision has been checked.
Its blocks are uncontained from the first lookup that reads the loss. The
flush walk leaves marked entries in their sets, and a later lookup of the set
must invalidate them. A lookup that invalidates a lost key writes back no
corrected way, but the scrub start still advances.

``dv/model/test_ref_model.cpp`` runs the rows of the Requests table, the
ingress and acknowledgement screening, evictions, folds, pacing and the mode
sequence against outcomes typed from the specification. It also plays a slice
that errs and checks that each check of the model fires (a flush step behind
the walk, a Flush ahead of the flush evictions or with a nonzero field, and a
request accepted while flushed among them).

Top-level harness
-----------------

The harness in ``dv/harness`` drives ``bzd_top`` from C++ under both
simulators. ``bzd_trace_mon.sv`` is bound to ``bzd_lookup`` and passes every
cycle's decision trace to the harness, which hands it to the model before the
outbound messages and inbound acknowledgements of the same cycle.

``bzd_slice_mon.sv`` is bound to ``bzd_top`` and measures response in and the
LLC request port over the whole run. The harness takes the maxima of every
model that the run builds and prints them before the pass line, as
``SLICE rsp_in_to_screen_max=<N> rsp_in_stall_max=<M>`` and
``LLC llc_req_wait_max=<W> llc_req_waits_over_bound=<C>``, so that a regression
can take the maximum over its runs. Cycles in reset are not counted, and a
reset ends a stall and drops the answers still queued.

The monitor also checks the slice's shares of the acknowledgement delay bound
(interface specification, "Tracker id and generation"). An answer screened
later after its last flit than the screening share allows, or a stall of
response in longer than its share, fails the run with ``$error``, unless the
LLC bank held a command past its bound (interface specification, "Ports")
during that time. Such an excess is excused and printed as a ``slice
monitor:`` line, and a model whose bank broke the bound prints how often it
did when it ends. The random LLC bank of the harness lowers ``llc_req_ready``
at random in each cycle, so it breaks the bound now and then, and
``held_answers`` stops it on purpose.

========================= =====================================================
Figure                    Definition
========================= =====================================================
rsp_in_to_screen_max      Longest time in cycles from the cycle in which
                          response in takes the last flit of an answer to the
                          cycle in which the tracker accepts or rejects it. An
                          answer screened in the next cycle counts 1. Messages
                          that response in drops or rejects itself never reach
                          the screen and are not counted.
rsp_in_stall_max          Longest run of cycles in a row with ``rsp_in_valid``
                          high and ``rsp_in_ready`` low.
llc_req_wait_max          Longest run of cycles in a row with ``llc_req_valid``
                          high and ``llc_req_ready`` low.
llc_req_waits_over_bound  Commands held past the LLC bank's bound, summed over
                          the models of the run.
========================= =====================================================

=========================== ======================================================
Component                   Behaviour
=========================== ======================================================
Cache models (128)          MESI L2 with a small capacity, a writeback buffer that
                            answers snoops with its data (once, after which the
                            copy is clean), one request or Put per
                            block, CompAck on every grant, and the obligations of
                            a cache in the specification. Stores write unique
                            values.
Mesh                        per channel and core pair in order, hop latency with
                            jitter, extra latency per core for skew, whole
                            messages with head and tail on request in and
                            response in, the response port served by due
                            cycle (see Acknowledgement budget), and a credit
                            returned for every outbound flit, some of them late
LLC bank and memory         random ``llc_req_ready``, per-block command order,
                            Data to the requester after a latency, Write to
                            memory with WriteDone, Flush with FlushDone
APB driver                  one access at a time, or pins given cycle by cycle
                            with the answer of every cycle, reset included,
                            register offsets from ``sw/include/bzd_regs.h``
Scoreboard                  the reference model, fed with every accepted request
                            and acknowledgement, every decision and every
                            outbound message
Other homes                 a stand-in for the home that a mode change moves a
                            block to, described below
Watchdog                    fails a run in which nothing is decided, sent or
                            accepted for 20,000 cycles while work is outstanding
=========================== ======================================================

Acknowledgement budget
^^^^^^^^^^^^^^^^^^^^^^

The slice screens acknowledgements correctly only if each one is taken on
response in no later than 511 cycles after the snoop or grant that it answers
left the slice (interface specification, "Tracker id and generation"). The
harness keeps to this bound at every run length, whatever its slow cores and
holds add, as follows.

* The LLC bank sends Data 8 to 16 cycles after it takes a ReadSend (the
  random tests' setting), and keeps the commands of one block in order.
* An InvAck, FwdAck, CompAck, or WbData or FwdData ahead of one, reaches the
  response port no later than 479 cycles after its snoop or grant left. Where
  the core's extra delay and the jitter would make it later, the mesh cuts
  them as far as needed, never below the hop latency, and moves the core's
  earlier messages on that channel forward with it, so the core's order is
  kept. A latency that a test sets for one message is not cut.
* The response port hands response in the message that is due first (its
  snoop or grant plus 511 cycles), together with any earlier messages of the
  same core, which go ahead of it. Messages that answer nothing timed, such
  as hostile copies, come after the due messages of other cores.
* The last 32 cycles cover the wait behind messages that are due earlier and
  the cycles in which the slice holds ``rsp_in_ready`` low.

In the random tests the legs before the port stay under the arrival limit, so
the cut is rarely needed there. The longest is a CompAck of core 81, the one
core that is slow in both directions, at up to 400 cycles: 16 in the LLC bank,
57 for Data (7 hops, jitter 8 and 40 extra from the home) and 327 for the
CompAck (7 hops, jitter 8, 60 extra to the home and a staged-fold hold of
250). The queue at the response port is what grows with run length. Long runs
of ``top_ecc_random`` queue up to 250 messages there behind the answers to
recoveries, so without the order by due cycle a CompAck could wait behind them
past the bound. Each run prints its longest acknowledgement delay, the longest
wait of an acknowledgement at the port and the longest queue.

This budget predates the split of the 511 cycles in the interface
specification ("Tracker id and generation") and does not follow it. The
specification gives the mesh, the cores and the LLC bank 384 cycles to offer
the first flit and the slice 124 more (40, 4 and 80), while the harness lets an
acknowledgement reach the port up to 479 cycles after its snoop or grant and
leaves the slice 32. Directed tests that hold an answer back on purpose offer
it up to about 450 cycles late (``top_ecc_recovery``). The harness therefore
relies on the slice's measured figures (at most 13 cycles to screening and 8
of stall in the long regression), not on its shares, and a slice that used its
whole share could fail these tests although it meets the specification.

The harness is a single slice, so a request that a new mapping sends to another
home leaves its view. The cache model treats that home as a stand-in that
serves the re-sent request from memory at once. A load checks memory against
the last store, a store writes memory and becomes the last store, and the
cache keeps no copy. A Put answered with Error (wrong home) is dropped, and
the test fails if its writeback buffer still holds dirty data that the flush
did not take. Since the flush has written every dirty block back before the
commit, memory holds the last store of every such block. Traffic after a
commit is drawn from the new mapping.

Hostile messages make up 1% of the operations of the random tests. Each
hostile operation is one of the following.

* An acknowledgement from a core that the snoop's tracker never targeted.
* A PutM from a core that does not own the block.
* An Upgrade from a former sharer that an Inv invalidated, or from a core that
  does not hold the block.
* A request with a reserved opcode, or a message of another class on request
  in, answered with Error 1 or 2.
* A request from a requester id above 127, which is dropped.
* A request for a block of another home, answered with Error 3. Its address
  maps to another home in every mode of the run.
* A reserved opcode, a message of another class, or a source above 127 on
  response in, which is dropped.

In addition, each snoop acknowledgement is sent twice with a chance of 2% and
each CompAck with a chance of 1%, the copy 1 to 1,000 cycles later. Many
copies arrive after their tracker has been reused. Every use of a tracker
lasts at least a round trip through the mesh, so no tracker is allocated 256
times in 1,000 cycles and a copy never meets its own generation again.

You run one test or group by hand from a build of ``top_random``, for example
``build/test/top_random/verilator/obj/sim +test=same_set +seed=3 +verbose``.
``+verbose`` prints every decision and every message at the ports.

Checks
------

The harness fails a run on any of the following.

* An outbound message or LLC command that the model does not expect, with any
  field different, a nonzero unused field, or a wrong tracker or generation.
* An LLC command for a block ahead of an earlier one for the same block.
* BackInvs of one region victim closer than the PACE interval.
* A decision for a request that was not accepted, ahead of an older request for
  the same block, or while a transaction locks its block or region.
* An expectation still open, or a request not complete, when the run drains.
* A block held by a writer and another cache at once.
* A load or a fill whose data is not the last store to that block.
* A block held by a cache that the directory does not record and no
  outstanding snoop still addresses.
* A region bit set for a block that another core holds.
* A flit sent without a credit, an output active in reset, ``req_in_ready``
  during the reset walk, or ``llc_rsp_ready`` low.
* At the end of a run, any counter, the error log, ERR_COUNT, IRQ_STATUS or
  ``irq`` different from the model. The first error's type, source and
  address are compared only when one error was logged, because events of one
  cycle can be logged in either order.
* A MODE write answered differently from the model, MODE not reading the
  pending mode after an accepted write, STATUS without the drain bit during
  the sequence, STATUS flushed before FlushDone reached the slice, a commit
  that is not applied while flushed or that changes anything at another time.
* A head accepted on request in later than the third cycle after the MODE
  write, until the commit.
* A Flush before every Write has its WriteDone.
* Once a run has injected an error, a PutAck that reaches its core more than
  511 cycles after its Put was decided, since a recovery relies on that bound
  (interface specification, "Obligations of a cache").
* An InvAck, FwdAck or CompAck accepted more than 511 cycles after the
  snoop or grant that it answers. This is the longest delay for which the
  generation screens acknowledgements (interface specification, "Tracker id
  and generation"). A CompAck is timed from the last ReadSend, GrantM or
  forward of its transaction. The harness keeps its own delays within this
  limit (see Acknowledgement budget), and each run prints the longest delay
  it saw. A failure names the cycles, counted from the snoop or grant, at
  which the message left its core, reached the port and was offered, and
  how many cycles the slice refused it.

Test plan
---------

Every top-level entry except ``top_random`` runs the harness that
``top_random`` builds, with its own ``+test`` group, so the design is compiled
once per simulator. The status is from the last run before this landing. An
entry that fails stays in the suite and is listed, with its reason, in
dv/known_issues.txt, so ``make test`` reports it apart and does not fail on it.

====================== ========== ================================================ ===========
Entry                  Seeds      What it covers                                   Status
====================== ========== ================================================ ===========
model_ref              1          Requests table, screening, evictions, folds,     passes
                                  pacing, checks that must fire (plain and with
                                  the sanitizers)
top_random             1 2 3 4    4,000 loads, stores and evictions over ten sets  passes
                                  of twelve regions, 1% hostile messages
                                  (duplicate and stray acks, PutM from a
                                  non-owner, Upgrade from a former sharer), LLC
                                  backpressure, late credits, skewed latency,
                                  counters and error log against the model (R5,
                                  R6, R15), requests that chase possible folds,
                                  bursts that lock every way of a set, fold
                                  counts and race cover points
top_quiet              1 2        the same traffic without hostile messages and    passes
                                  backpressure
top_directed           1          same-set gaps of 1 to 4 for extension then Put,  passes
                                  two misses for the last way, fold then lookup
                                  (R1); same-block gaps of 1 to 4 behind GetM on S
                                  and on R (R2); 2 to 48 GetM to one block with
                                  same-bank traffic (R3); CompAck before FwdAck
                                  (R4); Puts from sharers (R5); delayed and
                                  stale-generation acks (R6)
top_perf               1          lookup and first-flit latency on free ports and  passes
                                  beside writebacks (R8)
top_throughput         1 2        throughput sweep at occupancy 32, 60, 64, 96,    passes
                                  128 and 192 with per-port use (R8, R9, R16),
                                  sets drawn at random at occupancy 30 and 58,
                                  the one-bank stream at half rate (R10), and
                                  half and two thirds of the lookups in bank 0
                                  at the specification's rate (D9)
top_throughput_bank    1          two thirds, three quarters, eight ninths and     fails, listed
                                  all of the lookups in bank 0, and alternating
                                  runs of 20, each held to one request per cycle
                                  (D9)
top_throughput_hold    1 2        20 stream shapes that load one bank more than    passes
                                  the others, each held cycle by cycle to the
                                  write-buffer hold of the specification (D10)
top_modes              1 2        register sequence: MODE write in the first       passes     
                                  cycle after reset (R14), reset values, region
                                  sizes above 16 and writes during the drain and
                                  while flushed refused, commits outside flushed
                                  ignored; reset during the drain and while
                                  flushed; a flush that ends with a full dirty
                                  16-block region at PACE 40 still writing back
                                  (R13); five mode changes under random traffic
                                  with 1% hostile messages, requests held at
                                  request in across each switch and re-sent to the
                                  stand-in home (R11)
top_errors             1          error log one event at a time (reserved opcode,  passes     
                                  wrong class, misrouted, out-of-range requester,
                                  unexpected ack, stale Put and Upgrade, response
                                  in drops, refused MODE write) with type, source,
                                  address, ERR_COUNT and overflow; W1C clear of
                                  the log and of IRQ_STATUS; IRQ_EN per class;
                                  counter clear by write; unmapped offsets;
                                  InvAck, FwdAck and FwdData sent with a live
                                  tracker ahead of their snoop, which snoop
                                  credits held back 150 cycles keep in the slice;
                                  the same answers, and a region owner's WbData
                                  and InvAck for a block whose BackInv is still
                                  paced, taken by response in before their snoop
                                  and held there behind a Write at a stopped LLC
                                  port until it has left (``held_answers``); a
                                  zero-mask InvAck to a block victim's BackInv
                                  (``zero_mask_invack``)
top_suite_r1           1 2        ``random`` and the ``directed`` cases in plain   passes     
                                  sparse mode (MODE 0x20), set through the mode
                                  sequence after reset
top_suite_r2           1 2        the same with 2-block regions (0x21)             passes     
top_suite_r4           1 2        the same with 4-block regions (0x22)             passes     
top_suite_r16          1 2        the same with 16-block regions (0x24)            passes     
top_suite_hash         1 2        the same with hashed mapping (0x33)              passes     
top_suite_nolazy       1 2        the same with lazy merge off (0x03)              passes     
top_races              1 2        GetS 1 to 4 cycles behind its region's           passes
                                  eviction; PutM crossing the BackInv of a block
                                  or region victim; PutE and PutM crossing
                                  FwdGetS and FwdGetM; fold target locked; full
                                  dirty 8-block region victim at PACE 8;
                                  demotion with the owner's Put 1 to 4 cycles
                                  behind; Upgrade crossing an Inv; two cores
                                  alternating stores in one region; every way of
                                  a set locked; each with its cover points
top_races16            1          full dirty 16-block region victims at PACE 8     passes     
                                  and 20
top_storm              1          128 cores stream private regions into one set    passes
                                  (and into eight sets of one bank beside bursts
                                  that fill the retry queue, R3) while two cores
                                  alternate stores in one region, acks within 200
                                  cycles, worst acceptance to completion at most
                                  4,000 cycles, fold counts and race cover points
top_folds              1          a miss whose victim is a foldable EM block       passes     
                                  entry, one and two cycles behind the owner's
                                  PutE into the fold target or behind a miss that
                                  takes the set's last free way
top_early_invack       1          early owner InvAcks for blocks of a paced        passes     
                                  8-block region victim whose BackInv is not yet
                                  sent, one block and every such block
top_murphi             1          the protocol-model cases of                      passes     
                                  ``dv/tests/cases`` at their region size of 2
top_murphi_reset_mode  1          the same cases at the reset region size of 8     passes
top_reset              1 2 3      three resets at random cycles of random traffic; passes
                                  resets inside a PutM, a WbData and a FwdData;
                                  register reset values; a MODE write and headers
                                  without ``head`` in the first cycle after reset;
                                  credit counters after reset (R12, R14)
top_compress           1          32,768 private blocks in whole regions at        passes
                                  region size 8 and in block-only mode
                                  (requirement 3)
top_registers          1          response-in framing and rejected responses,      passes
                                  register map, unmapped reads, refused MODE
                                  writes only when refused
top_apb                1 2        APB transfers back to back and with idle gaps,   passes
                                  setup phases dropped for another address,
                                  counter clears, log, interrupts, PACE and MODE
                                  while busy beside traffic, a write to every
                                  unmapped offset, transfers from the first cycle
                                  after reset (see APB sequencing tests)
top_apb_reset          1 2        transfers whose setup phase comes before the     passes
                                  end of reset and whose access phase comes in
                                  the first cycle after it
top_ecc                1          single-bit and one-copy key errors corrected,    passes     
                                  counted and written back, a lost body in an
                                  invalid way, the fields of corrected records in
                                  plain and hashed modes and in a flush step (see
                                  ECC tests)
top_ecc_recovery       1          lost keys, lost bodies of block and region       passes     
                                  entries, the full dirty 16-block region (R7),
                                  several lost ways of one set, a locked entry,
                                  recovery beside a grant in flight (D4), a PutM
                                  across a recovery, a flush step, the fields of
                                  lost-body and lost-key records in hashed mode
top_ecc_random         1 2        the traffic of ``top_random`` with errors of     passes
                                  every kind injected into quiet sets
tracker_fields         1          acknowledgement fields that a tracker must       passes
                                  ignore (unused masks)
====================== ========== ================================================ ===========

The six mode suites at two seeds add about ten minutes of CPU time to
``make test``, about two minutes on 8 cores.

The top-level tests do not cover malformed flits on request in. ``top_modes`` resets the slice while a drain
runs on an idle slice and while it is flushed, and ``top_reset`` in traffic.

Some checks cannot run in some modes or are not reached at all, as follows.

* In plain sparse mode and with lazy merge off, the directed case "fold then
  lookup" is skipped and prints ``SKIP``, and ``random`` does not require the
  cover points that the mode cannot reach (demotion and region eviction need
  regions, fold needs regions and lazy merge), nor the race cover points that
  the mode cannot reach (see Race cover points).
* The stale Get from the recorded owner (type 9) and malformed messages
  (type 4) are not injected, because the cache models never send them.
* ERR_COUNT saturation is not reached, which would take 2^32 events.

Held answers
------------

``held_answers`` in ``top_errors`` checks that an answer is judged by the
cycle in which response in takes its last flit, not by the cycle in which the
slice screens it. It stops the LLC port (``llc_req_ready`` low) and lets a
FwdData or WbData reach response in, so that its Write waits at the port and
every message behind it waits at response in. The answers are then sent with
the tracker and generation of a live transaction, from a core whose snoop
has not yet left:

* two InvAcks for the Invs of a GetM to nine sharers, which wait for snoop
  credits that return after 150 cycles,
* a FwdData and a FwdAck for a forward that waits for a credit in the same
  way, with the tracker and generation that the specification predicts (the
  lowest free tracker, its generation plus one),
* the owner's WbData and InvAck of a paced region victim (PACE 60) for a block
  whose BackInv has not yet left, sent behind the WbData of the victim's first
  BackInv.

The port is released only after each of those snoops has left. The case is
reached only when each answer's last flit came after the held data and
before its snoop, and the snoop before the release. The region victim's case
also requires the owner's own InvAck for the first block, which waits behind
that block's WbData while the BackInv of another block leaves, to be accepted. Each answer must be
rejected as not expected: CNT_REJECT rises by the number of answers, ERR_INFO
holds type 6 with the source and address of the first of them, ERR_COUNT
equals that number, and IRQ_STATUS bit 0 and ``irq`` are set. The real
answers that follow are accepted, the grants and the writebacks complete, and
the run ends with the counters, the log and IRQ_STATUS equal to the model's.

``zero_mask_invack`` evicts a block entry EM whose owner holds the block dirty
and, in the cycle after the BackInv leaves, answers it from the owner with an
InvAck whose mask is 0. It must be rejected as type 6 because it does not echo
the mask, and the owner's WbData and InvAck that follow must complete the
eviction with the block written to the LLC.

Held answers are not sent for a block victim or a recovery, and no answer is
timed to arrive in the very cycle of its snoop or in the cycle after it while
held, because the cycle in which a snoop waiting for a credit leaves is not
given by the specification.

Reset tests
-----------

``top_reset`` resets the slice together with the mesh links, the cache models
and the LLC bank, as the interface specification requires, and restarts the
reference model. Messages in flight and the caches' contents are dropped, the
LLC bank drops its queued commands and keeps its memory, and the last store of
every block becomes what memory holds. During every reset cycle the harness
offers a flit on request in and response in, a WriteDone on the LLC response
port and a credit on both credit inputs, and it checks that every output named
in the specification is low. The rest of a message that an inbound port had
started before the reset is offered again from the first cycle after it, as
flits without ``head``, and must be taken and dropped without a response, a
count or a log entry.

============= ==============================================================
Case          What must happen
============= ==============================================================
traffic       Three resets, each for 1 to 8 cycles at a random cycle of
              random traffic with hostile messages and backpressure and at
              least four transactions in flight. In the first cycle after
              each reset a MODE write is refused with PSLVERR, ID reads its
              value, response in takes the flit it is offered and
              ``llc_rsp_ready`` is high. Traffic resumes at once and the run
              ends with the scoreboard, the four invariants and the
              registers clean.
putm          A reset after 1 to 4 of the 5 flits of a PutM. The data flits
              left over are taken after the reset walk and dropped, no Write
              or PutAck follows, and the next header is decoded.
wbdata,       A reset after 1 to 4 of the 5 flits of a WbData or a FwdData.
fwddata       Response in takes the leftover flits from the first cycle and
              drops them, and a stray InvAck after them is rejected (type 6).
registers     Registers changed and counters and log filled by traffic,
              then a reset. Every register is read back to back from the
              first cycle after reset and must show its reset value from
              ``sw/include/bzd_regs.h`` (STATUS shows the reset walk), an
              unmapped read returns 0 with PSLVERR, and after the walk STATUS
              shows idle and ``irq`` is low. A second reset in traffic has a
              MODE write, a GetS header and an InvAck header without
              ``head``, and a stray InvAck in its first cycle. The headers
              without ``head`` must be dropped.
credits       Credits return 600 cycles after each flit. Twelve region
              evictions and twelve PutE use up both counters and the slice is
              reset while it waits, with the credit inputs high during the
              reset. After it, the same bursts must send exactly 8 snoop and
              8 response flits before the first credit returns, and all 12 of
              each in the end.
============= ==============================================================

``+reset_case=NAME`` runs one case, for example
``build/test/top_random/verilator/obj/sim +test=reset +reset_case=putm
+verilator+seed+2``.

The results below were measured under Verilator with seeds 1 to 3.

============= ================================================================
Case          Result
============= ================================================================
traffic       Nine resets with 58 to 63 transactions in flight, six of them
              inside a WbData. Every first-cycle check passes, and the
              scoreboard, invariants and registers are clean. Each reset
              fails the output check, because ``irq`` is high in its first
              cycle with ``rst_n`` low.
putm,         Resets after 2 or 3 of the 5 flits. The leftover flits are
wbdata,       taken and dropped, and every check passes, except the ``irq``
fwddata       check of the power-on reset with seed 1.
registers     All 21 registers read their reset values from the first cycle
              and the unmapped read returns 0 with PSLVERR (seeds 1 and 3).
              The ``irq`` check fails as above. With seed 2 the run stops in
              the second cycle of the first reset on the tracker checker's
              ``a_retire_finished`` assertion.
credits       8 snoop and 8 response flits before the first credit returns,
              and all 12 of each in the end. Passes, except the ``irq`` check
              of the power-on reset with seed 1.
============= ================================================================

APB sequencing tests
--------------------

``top_apb`` drives the APB port pin by pin while light traffic runs beside it
(loads, stores and Puts of 128 cores over four sets of 20 regions, so that
lookups, region hits, demotions, evictions and folds are counted). In every
access phase ``pready`` must be high, a read must return what the interface
specification and the reference model give for its cycle, and a write must end
with PSLVERR exactly when the specification refuses it. A write to an unmapped
offset must end with PSLVERR and change, count and log nothing, as a read of
one returns 0 with PSLVERR. ``pstrb`` and ``pprot`` are random on every write,
the address, data and direction are random in idle cycles, and ``irq`` is
checked in every cycle.

The expected values come from a register shadow in ``dv/harness/bzd_apb.cpp``.
It applies each write in its access phase, so the next transfer must see it. It
takes every event that the model counts or logs in the cycle in which the
harness saw it: the decision for the lookup, region, demotion, merge and stale
counters and the log, and the Inv or BackInv on snoop out for CNT_DIRINV. The
specification gives no cycle in which a counter, the log, IRQ_STATUS or STATUS
shows such an event, nor how a clear and an event of the same cycle are
ordered, so the test lets every event show up to 2 cycles before or after that
cycle. A refused MODE write counts and logs in the same way. STATUS idle may
differ from the model by 18 cycles (the 16-cycle retire window and those 2),
and it is not checked during a mode change, because the model starts every
flush eviction when the drain ends. ``irq`` may follow IRQ_STATUS and IRQ_EN
one cycle late. A read whose value this leaves open must lie in the range that
the allowed cycles give, and each case prints how many checks had one legal
answer.

=============== ===============================================================
Case            What is driven
=============== ===============================================================
back_to_back    Every register written and read back at once on a quiet slice,
                then eight bursts of 150 to 300 transfers with no idle cycle,
                over the whole 4 KB map (a quarter of them unmapped) with random
                data, beside traffic.
gaps            Six bursts with 0 to 40 idle cycles ahead of each transfer. One
                transfer in five has a setup phase of another transfer in the
                cycle before its own, often a write of all ones to the register
                that it reads, and the dropped setup phase must change nothing.
side_effects    Every counter is cleared and read back at once beside reads of
                other counters while they count. Two refused MODE writes are
                each followed at once by reads of the log, ERR_COUNT, the
                address and IRQ_STATUS. ERR_INFO is written with and without
                bit 0, IRQ_STATUS is cleared bit by bit while IRQ_EN changes,
                and PACE falls from 24 to 8. A MODE write of the applied mode
                is followed at once by a refused one and an ignored commit,
                STATUS is polled to flushed, and a refused write, the commit
                and at once a new accepted MODE write follow.
unmapped_writes Each of the 1,002 unmapped word offsets is written once on a
                quiet slice, half of them with all ones, and each write is
                followed at once by a read. 300 more follow beside traffic.
resets          Every register read and the writes with side effects back to
                back from the first cycle after reset, also after a reset that
                follows a setup phase of a write that the requester drops.
                Resets inside random bursts, each followed by a burst from the
                first cycle after it.
=============== ===============================================================

In ``top_apb`` the requester is reset with the slice, so the bus is idle in
reset and a transfer that has not completed is dropped. ``top_apb_reset``
keeps the requester running. Each transfer of a list of reads and writes has
its setup phase in the last cycle of a reset of 1 to 8 cycles, or in the cycle
before the reset with its access phase held through it. The access phase in
the first cycle after reset must complete as a transfer that started in that
cycle would (interface specification, section "Reset"), and ``pready`` must be
low in every access phase in reset, since no port accepts a transfer while its
logic is in reset.

You can run one test with
``build/test/top_random/verilator/obj/sim +test=apb +verilator+seed+2``, and
``+verbose`` prints every transfer and every change of ``irq``.

The results below were measured under both simulators with seeds 1 and 2.

=============== ===============================================================
Test            Result
=============== ===============================================================
top_apb         Passes. Seed 1 drives 6,893 transfers, of which 6,432 have one
                legal answer, and seed 2 drives 7,247, of which 6,790 have one.
                ``irq`` is checked in about 43,000 cycles per seed. Every write
                to an unmapped offset ends with PSLVERR.
top_apb_reset   Passes. Seeds 1 to 20 of the list without ID, PARAMS, STATUS
                and MODE also passed under Verilator, among them 15 reads
                whose setup phase fell in a reset of one cycle, and seeds 1
                to 12 of the full list. A STATUS read over a reset is checked
                only within the two-cycle window of the harness, which covers
                the busy state before the reset, so a register block that read
                the idle bit as 0 there still passed seeds 1 and 12 (tried on a
                copy).
=============== ===============================================================

Compression test
----------------

``top_compress`` runs one trace twice, at region size 8 (the reset mode) and
in block-only mode, which it selects with the mode sequence of the interface
specification (MODE write, STATUS flushed, CONTROL commit). The trace covers
32,768 blocks of this home, twice the entry count, in 4,096 regions of 8
blocks. Each core owns 32 regions, drawn from the seed, and touches every block
of them once with GetS or GetM, and no block is shared. At region size 8 the
regions spread over all sets, four to a set. In block-only mode the same
home-local block numbers are split into set and upper fields again, so both
runs touch 32,768 distinct blocks of this home. The caches hold 512 lines
each, so no block is evicted by its cache.

Each run counts Inv and BackInv on snoop out and compares the count with
CNT_DIRINV and with the reference model, then checks every register against
the model. The test fails when the region-size-8 count is not zero, when the
caches no longer hold all 32,768 blocks at region size 8, or when the
block-only count is zero or that run cannot start.

============================ =========== ====================================
Run (seed 1, Verilator)      Required    Measured
============================ =========== ====================================
region size 8                0           0 (32,768 blocks cached, 33,156
                                         cycles)
block-only                   above 0     not run, the mode change stops at
                                         STATUS flushed
============================ =========== ====================================

ECC tests
---------

The harness injects errors into the directory array through the DPI
functions of the macro models (SECDED code, "Injecting errors"). To find the
way of a set that holds an entry, it reads both key copies and the body of
every way with ``peek_bit`` and decodes them with its own SECDED decoder,
which it builds from the column order given there. Key copy A is used unless
it is uncorrectable, as in the array. The entry's address is rebuilt from the
tag, the set and the home id. The harness then flips bits of one codeword,
checks that the word now decodes as intended, and tells the reference model
(``RefModel::inject``) the set, the way, the entry and the fault.

=========== ================================= ===================================
Fault       Bits flipped                      Outcome in the specification
=========== ================================= ===================================
Single      one bit of key copy A, key copy   corrected, written back, type 10
            B or the body
KeyCopy     two bits of one key copy          the other copy is used, counted as
                                              corrected
Body        two bits of the body              recovery, type 11 (counted as
                                              corrected in an invalid way)
Key         two bits of each key copy         way invalidated, uncontained,
                                              type 12
=========== ================================= ===================================

Bits of a set are flipped only while no request of that set is accepted and
undecided and no decision of the set has been made for 32 cycles (48 in the
random test). The wait assumes that every write record of the set has left
the write buffer by then, so that no buffered record can overwrite the flip or
hide it behind its patch. That holds while every lookup writes, and the
README, section "Known issues", gives the case in which it may not. The
harness fails a run that injects at any other time. Blocks that the model
reports as uncontained (``RefModel::uncontained_blocks()``) are exempt from
the invariants and the data checks from then on, including the cache models'
checks of the snoops they receive.

The cases below run in two entries. ``top_ecc`` runs ``ecc_single``,
``ecc_key_copy``, ``ecc_invalid_body``, ``ecc_log_fields`` and ``ecc_log_both``, and
``top_ecc_recovery`` runs the others. Each case starts from reset at region size 8, unless the table
says otherwise, clears the error log and IRQ_STATUS before it injects, and
reads CNT_CORR, CNT_UNCORR, CNT_DIRINV, ERR_INFO, ERR_ADDR, ERR_COUNT,
IRQ_STATUS and ``irq`` through the register header. The lookups of one set
are at least three cycles apart, so the counts below are exact by the
counting rule of the specification. The first record of the log must match
the model's in every field (type, source, way, region flag and address) and
name the entry that the case injected into: its way as the array holds it,
the block address of a block entry or the first block of a region entry at
the applied region size, or only the set for a lost key. Each clear of the log
must leave ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI and ERR_COUNT at 0. At its end
every case also compares all counters, the log and IRQ_STATUS with the model.

======================== =================================== ==================================================
Case                     Fault                               What must happen
======================== =================================== ==================================================
``ecc_single``           one bit in key copy A, key copy B   The next lookup of the set adds 1 to CNT_CORR and
                         and the body, of a block entry      logs type 10 with the entry's way and address,
                         S {2, 3} and of a region entry      IRQ_STATUS bit 2 and ``irq`` are set, and the way
                         with two dirty blocks               then reads clean with the same entry. A second
                                                             lookup adds nothing. A GetM still invalidates both
                                                             sharers, and a GetS is still forwarded to the owner.
``ecc_key_copy``         two bits in key copy A, then in     A GetS of one block is forwarded to the owner, so
                         copy B, of a region entry with      the entry was found through the other copy. CNT_CORR
                         three dirty blocks                  adds 1, the way is written back and a later lookup
                                                             adds nothing.
``ecc_invalid_body``     two body bits of an invalid way     Counted as corrected (type 10) and cleared by the
                                                             write-back. The record names the way. Its region
                                                             flag and address are not checked, because an
                                                             invalid way holds no entry.
``ecc_key_lost``         both key copies of a region entry   The lookup of the set's block entry reports the
                         beside a block entry S              loss and decides its GetS, and no snoop is sent.
                                                             CNT_UNCORR adds 1, type 12, IRQ_STATUS bit 3. The
                                                             way reads invalid, the owner keeps its blocks in M
                                                             and the model lists them as uncontained. A later
                                                             lookup adds nothing.
``ecc_key_lost``         both key copies of one of 16        A store of a new region reports the loss and is
                         region entries of a full set        decided in the same lookup with a victim, because
                                                             the lost way counts as locked. The lost way then
                                                             reads invalid.
``ecc_key_lost``         both key copies of one region       One lookup reports the recovery and the lost key
                         entry and the body of another, in   together, and its GetS waits for the recovery and
                         a set of three                      then gets E. CNT_UNCORR adds 1, and ERR_COUNT
                                                             reads 2 with the overflow bit set.
``ecc_key_lost``         both key copies of two of three     The flush step that evicts the third entry
                         region entries, before a change     invalidates at least one lost key. What the walk
                         to region size 4                    leaves is invalidated by the first request of the
                                                             set after the change, which is decided beside it.
``ecc_body_block``       the body of a block entry S with    One recovery: one BackInv to each core with the
                         four sharers, and of one in EM      block's bit, 128 InvAcks and, for the dirty block,
                         whose owner holds it dirty          one WbData. CNT_UNCORR adds 1 and CNT_DIRINV 128,
                                                             type 11. Every holder gives the block up, the LLC
                                                             holds the last store, and a later GetS gets E.
``ecc_full_region``      the body of a full dirty 16-block   One BackInv per core with the region's first block
                         region entry at region size 16,     and mask 0xFFFF, sixteen WbData. A GetS of a block
                         set through the mode sequence       of the region, sent when the recovery starts,
                                                             waits and is decided only after the 128th InvAck,
                                                             which core 127 sends 300 cycles late.
``ecc_several_ways``     the bodies of ways 1 to 3 of a set  One miss meets all three. Each lookup takes one
                         of four region entries, injected    lost way, the lowest first, so three recoveries
                         from way 3 down                     start, and their tracker ids rise with the way
                                                             because a new transaction takes the lowest free
                                                             tracker. Way 0 is untouched.
``ecc_locked_entry``     the body of a block entry EM {4}    No recovery BackInv leaves before the GetM's
                         whose GetM on S still waits for a   CompAck is accepted, which is later than the
                         late InvAck and then a late         recovery's 512-cycle hold would allow.
                         CompAck
``ecc_grant_in_flight``  the body of core 1's region entry   Recovery beside a grant in flight (design review
                         after a GetM extended it, while     D4). No recovery BackInv leaves before core 1's
                         the LLC holds its data back for     CompAck is accepted, core 1 gives both blocks up
                         300 cycles                          with their data, and a later GetS of the block
                                                             gets E with core 1's store.
``ecc_putm_recovery``    the body of core 1's region entry   Core 1's PutM of one block is decided and its
                         after core 1's PutM of one block    PutAck is held 400 cycles on response out, while
                         is decided, with the PutAck still   snoops to core 1 are not delayed, and core 3 takes
                         on its way                          the block in M and stores before the recovery's
                                                             lookup. Core 3's block entry keeps that block out
                                                             of the mask (0xFD00), so the recovery gets exactly
                                                             one WbData (core 1's other block), core 3 keeps
                                                             the block in M and a later GetS returns its store.
``ecc_region_tracked``   the body of core 5's region entry   Core 5 holds blocks 0 and 1 (block 1 dirty) and
                         of two blocks, block 0 shared       sends an Upgrade of block 0, whose lookup starts the
                         with core 6 through a block entry   recovery and waits. The mask leaves block 0 out,
                         S; then beside core 7's region      every InvAck echoes it, and core 5 still holds
                         entry of the region (block 4); then block 0 in S at the 128th InvAck. The Upgrade is
                         with both key copies of core 7's    served after that (Inv to core 6, core 5 ends in M)
                         entry lost too                      and fresh reads return every store. Core 7's block
                                                             is left out while its entry reads correctly (mask
                                                             0xEE00) and stays in when its key is lost (0xFE00).
``ecc_flush_step``       the body of a region entry with     A flush step of the change to region size 4
                         three dirty blocks, before a mode   recovers the entry (one BackInv per core with the
                         change                              region's mask, three WbData), and the change
                                                             completes with the LLC holding every store.
``ecc_log_fields``       one error at a time, the log        Each record is type 10 with the entry's way, its
                         cleared between them: one bit in    region flag and its address. Every entry uses an
                         the body of a block entry S, one    upper field that reaches bit 41, so ERR_ADDR_HI is
                         bit in key copy A and two in key    not 0, and every region entry holds only the last
                         copy B of region entries, at        block of its region, so the record must clear the
                         region size 8; then one bit in key  block index. The flush step's record gives the
                         copy B of a region entry and in     region's first block at region size 16, the size
                         key copy A of a block entry, in     applied during the walk.
                         hashed mode at region size 16;
                         then one body bit of a region
                         entry before a change to plain
                         mode at region size 4
``ecc_log_lost``         in hashed mode at region size 16,   Type 11 with the way, the region flag and the
                         one at a time: the body of a        region's first block, then type 11 with the way and
                         region entry with blocks 3 and 12   the block's address, then type 12 with the way, no
                         dirty, the body of a block entry    region flag and only the set in ERR_ADDR_LO.
                         EM whose owner holds it dirty, both
                         key copies of a region entry
``ecc_log_both``         the body of the region entry in     One lookup invalidates the key and recovers the
                         the lowest way of a set of three,   body. The first record is type 12 with the lost
                         both key copies of the entry in     key's way and the set, although the body's way is
                         the highest                         lower. The recovery is the second error, so
                                                             ERR_COUNT reads 2 with the overflow bit set, while
                                                             CNT_UNCORR adds 1. IRQ_STATUS holds bit 3 alone and
                                                             ``irq`` is high.
``ecc_hostile_wbdata``   the body of core 5's region entry   Core 5 holds blocks 0 and 1 (block 1 dirty), and
                         of two blocks, block 0 shared       the mask leaves block 0 out. Core 6's InvAck is held
                         with core 6 through a block entry   300 cycles, and as soon as its BackInv has left,
                         S                                   core 6 sends WbData for block 0 with new data and
                                                             the recovery's tracker and generation. It must be
                                                             rejected: CNT_REJECT adds 1, and the log, cleared
                                                             after the recovery's own type 11 record, holds
                                                             type 6 with source 6 and block 0, no overflow,
                                                             ERR_COUNT 1 and IRQ_STATUS bit 0 alone. Core 5's
                                                             WbData for block 1 is accepted and written. A GetS
                                                             of block 0 from core 9, sent when the hostile data
                                                             arrives, waits for the recovery and returns the old
                                                             data, which the LLC still holds.
======================== =================================== ==================================================

Every recovery must send its first BackInv no sooner than 512 cycles after
the lookup that started it, and a lookup that starts a recovery must leave its
request waiting. A lookup that reports only a lost key decides its request.
The four ``ecc_key_lost`` rows run in one entry of the harness.

``top_ecc_random`` runs the traffic of ``top_random`` (loads, stores and
evictions, 1% hostile messages, LLC backpressure, late credits and skewed
latency) over 24 sets of four regions, with the lock bursts and fold chases
but without staged folds. From cycle 1,000 on, every 150 to 350 cycles it
flips bits in a valid, clean way of a quiet set, drawn from the seed, with
the faults in the order Single, Body, KeyCopy, Single, Key, Body. After the
drain it requires that a later lookup saw every kind of fault at least once,
that exactly one lookup started a recovery for every lost body that a lookup
saw and every such recovery was answered by all 128 cores, that exactly one
lookup reported every lost key that a lookup saw, and that CNT_UNCORR is at
least the number of lost entries seen. The counters, the log and IRQ_STATUS
are then compared with the model, which gives their exact values.

In the D4 case the later GetS is granted E, not forwarded. The recovery
invalidates core 1's region entry and takes both blocks from core 1 once its
CompAck is in, so the block is untracked when the GetS arrives, and the
invariants and the data check show that core 1 no longer holds it.

The ECC tests do not cover the following.

* A recovery BackInv that finds a stale copy in the owner's writeback
  buffer. ``ecc_putm_recovery`` was written for it, but its block has a
  block entry of its own and is now left out of the recovery mask, so the
  BackInv no longer names it.
* A single-phase grant, such as the extension in ``ecc_grant_in_flight``, is
  acknowledged within 511 cycles of its grant, so its CompAck always comes
  before the 512-cycle hold of a recovery decided after it. That case alone
  cannot tell the hold from the rule that waits for older trackers, and
  ``ecc_locked_entry`` covers the rule with a GetM whose Invs are answered late.
* Lookups of one set closer than three cycles, hard faults corrected on every
  lookup, and correctable errors in several ways of one set, whose counts the
  specification bounds but does not fix, are not injected by the directed
  cases. The random test meets some of them and relies on the model.
* A lookup that finds no free tracker for its recovery is not forced.
* The pseudo-LRU bits have no ECC and are not flipped.
* When one lookup sees correctable errors in several ways, the model logs the
  entry of the way that the lookup writes back, and for several lost bodies or
  lost keys the lowest such way. No directed case depends on this choice.
* The model keeps entries, not ways, so it is not told of a fault in an
  invalid way. ``ecc_invalid_body`` checks its own figures and then clears
  CNT_CORR and the log in the slice and the model before the register check.

``top_random`` fails a seed that misses any of these cover points.

===================== ======================================================
Cover point           Counted when
===================== ======================================================
demotion              GetS finds a region bit of another core
fold                  a block victim is folded into its owner's region entry
region eviction       a region entry is evicted
CompAck first         a forward's CompAck is accepted before its FwdAck
stale Put             a Put does not match the record
===================== ======================================================

Race cover points
^^^^^^^^^^^^^^^^^

The random tests also count the race cases of the corner-case list from what
the harness sees on snoop out and in the decision trace, with the model's
record of which transactions are still open. Each run prints every count and
fails when a case that its traffic is configured to reach stays at zero.
A crossing is counted when the later message is parked or decided stale
within 400 cycles of the snoop it crossed.

In ``top_random``, ``top_quiet`` and the mode suites, three kinds of
targeted traffic run beside the random loads and stores.

* A miss or a demotion sent into a full set that holds a foldable block
  entry is followed, one to four cycles later, by the owner's PutE of that
  block when it is clean, or else by another core's load of it.
* Every 2,000 cycles sixteen cores take new regions of one set and their
  CompAcks are delayed by 200 cycles, so that every way of that set is locked
  for a while.
* Every 500 cycles, with at most three running at once, a staged fold starts
  in a set that no other traffic uses. A core loads a block, and once it
  holds the block in E a second core loads it and the first core's PutE
  follows one cycle later, so the PutE crosses the FwdGetS of the demotion
  and leaves the first core a sharer. A third core's GetM, one cycle behind,
  invalidates both and leaves the block entry EM. Misses whose CompAcks are
  delayed by 250 cycles then fill every way but one, and the owner's load of
  another block of the region takes the last way with a new region entry. A
  miss into the full set 150 cycles later folds the block, because the block
  entry is now the least recently used way. Every other staged fold sends
  the miss in the cycle after the owner's load and delays the owner's
  CompAck, so the fold target is locked and the block is evicted instead. A
  second miss follows one cycle later and parks, since every way of the set
  is then locked. The cores of a staged fold send nothing else until the miss
  is decided, and each staged fold prints what became of its block.

Staged folds need region entries, so they do not run in plain sparse mode. A
fold one to four cycles before a lookup of its block stays rare, because most
folding lookups are parked and come out of the retry queue at a time that the
traffic cannot choose.

================================ ================================================ ======================
Cover point                      Counted when                                     Required in
================================ ================================================ ======================
second sharer while its region   a GetS, GetM or Upgrade of another core meets a  top_random, top_quiet,
is the victim                    region under eviction                            storm_bank
PutM crossing a BackInv          a PutM is parked or stale while its sender owes  top_random, top_quiet,
                                 the BackInv of that block                        storm_bank
PutM or PutE crossing a forward  a Put is parked or stale while its sender owes   top_random, top_quiet
                                 a FwdAck for that block
merge target locked              an EM block victim with a fold target is         top_random, top_quiet
                                 evicted, because the target is locked or its
                                 transaction has just retired
fold 1 to 4 cycles before a      a lookup of a folded block is decided 1 to 4     none (reached by some
lookup of the block              cycles after the fold                            seeds of top_random)
fold of a block left in EM by    a folded block entry became EM through Invs to   top_random, top_quiet
Invs                             its other sharers
demotion with the owner's Put    a crossing Put follows a demotion of its block   top_random, top_quiet
in flight
Upgrade crossing an Inv          an Upgrade is parked or stale while its sender   top_random, top_quiet
                                 owes the InvAck of that block
two cores alternating stores in  GetM or Upgrade decisions of one region come     top_random, top_quiet,
one region                       from cores c, d, c in turn                       storm_set, storm_bank
every way of a set locked        a request parks in a set whose 16 entries are    top_random, top_quiet,
                                 all locked                                       storm_set
full 16-block region victim      a region victim has 16 present blocks            none (needs region
                                                                                  size 16, see
                                                                                  top_races16)
================================ ================================================ ======================

The mode suites run the plan of ``top_random``. Its ``random`` test drops the
cases that the applied mode cannot reach and prints each of them with its
reason. Region sizes 2 to 16 and hashing keep every case.

=================== =============================================== ==================================
Applied mode        Cases not required                              Reason
=================== =============================================== ==================================
region size 1       second sharer while its region is the victim,   there are no region entries, so
                    demotion with the owner's Put in flight, merge  nothing is demoted, evicted as a
                    target locked, fold of a block left in EM by    region or folded
                    Invs
lazy merge off      merge target locked, fold of a block left in    no block entry is ever folded
                    EM by Invs
=================== =============================================== ==================================

The counts below were measured with the seeds of each entry, where random N
is ``top_random`` and quiet N is ``top_quiet`` with seed N. Both simulators
gave the same counts. The last column is the lowest count over the twelve
runs of the mode suites that require the case. Fold 1 to 4 cycles before a
lookup was reached 0 to 4 times per run.

================================ ======== ======== ======== ======== ======== ======== ========
Cover point                      random 1 random 2 random 3 random 4 quiet 1  quiet 2  suites
================================ ======== ======== ======== ======== ======== ======== ========
second sharer while its region   412      460      411      487      477      430      108
is the victim
PutM crossing a BackInv          34       45       58       27       36       25       28
PutM or PutE crossing a forward  53       50       51       54       61       55       12
merge target locked              8        10       9        7        8        7        7
fold of a block left in EM by    10       11       14       13       11       12       7
Invs
demotion with the owner's Put    45       46       43       43       37       43       36
in flight
Upgrade crossing an Inv          21       23       24       37       37       23       11
two cores alternating stores in  187      213      196      206      221      247      103
one region
every way of a set locked        19       18       27       19       19       20       17
================================ ======== ======== ======== ======== ======== ======== ========

The directed tests reach every case on their own: ``top_races``,
``top_races16``, ``top_directed`` (fold then lookup), ``top_folds`` and the
protocol-model cases.

Protocol-model cases
^^^^^^^^^^^^^^^^^^^^

Each file ``dv/tests/cases/murphi_*.txt`` describes one counterexample or race
case of the protocol models (see the protocol models document). The harness
runs each of them as a directed test with the reference model and the
invariants on, with the cores 0, 1 and 2 of the description and the other
ways or trackers held by requests whose CompAck is held back. A case prints a
line that begins with ``--`` and names it, its cover points and its result
line. Cases with gaps run once per gap that the description gives.
``top_murphi`` runs the cases at their own region size of 2, which needs a
mode change, and ``top_murphi_reset_mode`` runs the same sequences at the
reset region size of 8, where A0 and A1 still share a region and B0 lies in
another region of the same set.

Measured results
----------------

The figures below were measured under Verilator with seed 1. Lookup latency
is counted from the cycle request in accepts a one-flit request to the cycle
of its decision trace, which includes the ingress cycle.

A request issues into S1 four cycles before its decision trace, and its
tracker retires two cycles after response in accepts its last acknowledgement
or its CompAck. Its occupancy is the difference. The throughput of a run
counts the requests in a window of whole 64-request groups from the 500th
decided request and divides them by the cycles between the decisions at its
ends, and the occupancy is the mean over the same requests. In
``top_throughput`` the target is the rate that the interface specification,
section "Performance", gives for the stream (``min(1, 64 / occupancy)`` for
the sweep). The pass line is the target less one request over the window's
cycles, the counting resolution.
The cache models' CompAck delay sets the occupancy of each point. Request in
is offered a header in every cycle from the cores in turn, the LLC bank is
always ready and answers after a fixed 8 cycles, and credits return after 1
cycle.

The sweep sends conflict-free GetS and GetM in turn with LLC hits to the sets
in order, so the four array banks take turns. Two points of ``top_throughput``
send 12,800 GetS instead, each for block 0 of a new region in a set drawn at
random from the seed, so that a cycle lost now and then, as after a long run
of requests to one bank, shows in the window. A set takes at most 15 regions
of one stream, so nothing is evicted. Every point fails when the stream
evicted or forwarded, or when a request was not decided exactly once and
retired. Each point also prints the longest run of decisions in one bank (the
bank of a set is given in the directory array notes, section "Storage
layout") and the gaps between decisions in its window. Neither random-set
point loses a cycle in its window of 11,776 requests on seeds 1 and 2.

The bank-share streams send 4,000 GetS, each for block 0 of a new region, in
runs of ``n`` lookups in bank 0, each run followed by ``m`` lookups in banks
1, 2 and 3 in turn, so that bank 0 takes a share ``n / (n + m)`` of the
lookups. The one-bank stream sends GetS and GetM in turn to the sets of bank
0. In ``top_throughput`` the stream with ``n`` and ``m`` of 1 is held to one
request per cycle, the stream with ``n`` of 2 and ``m`` of 1 to the
specification's 0.75, and the one-bank stream to half a request per cycle.
``top_throughput_bank`` holds the streams with ``n`` of 2, 3 and 8 and ``m``
of 1, the stream with ``n`` and ``m`` of 20, and the one-bank stream to the
requirement's one request per cycle. It runs every stream even after one has
failed, so that each rate is printed. The streams miss that target, so the
test is a known issue.

Every point whose sets follow a fixed order, all but the two random-set
points, counts the lookups of its busiest bank in the window and fails when
they differ by more than one request from the count that its shape puts
there. A bank-share point also checks that three repeats of its shape put
exactly ``3 n`` lookups in bank 0.

``top_throughput_hold`` checks the write-buffer hold of the interface
specification, section "Performance", lookup by lookup. It drives 20 streams
of 4,000 GetS with LLC hits, one header per cycle at an occupancy of 30, whose
banks follow fixed or seeded shapes. Among them are alternating runs of 15, 16
and 20 in bank 0 and elsewhere, runs of 40 in bank 0 followed by 30 elsewhere,
runs of 15 in each bank in turn, two banks hot in turn, shares of 5/9 and 2/3
in bank 0, bursts of two thirds inside random traffic and runs of 14 to 16
amid round-robin traffic. Others have a largest lead of 12 or 13 next to a
run of 11. A predictor written from the specification's text computes the
banks' backlogs from the issue cycles, holds S1 where they add up to 16 or
more, and gives the held cycles before every lookup. It is first checked
against the three examples of the text. The test fails at the first lookup
whose held cycles differ from the prediction, when the slice is held while no
bank has led by more than 11 lookups, when a stretch with a lead of 16 or more
is not held, when the 5/9 and 2/3 shapes, whose lookups outside bank 0 come
one at a time, run below the pass line of ``1 / (2 f)``, and when the runs of
40 and 30 run above that rate, their ceiling, by more than one request over
the window. ``make
test-top_throughput_hold SEEDS="1 2 3 4"`` matched every lookup of every shape
under both simulators. It gave, for example, 125 held cycles for alternating
runs of 16, 1,321 for the 2/3 share, 1,425 for runs of 40 and 30 (0.7371
requests per cycle against a ceiling of 0.875), and none for alternating runs
of 15 or for runs of 15 in each bank in turn.

=============================================== =============== ===============
Item                                            Required        Measured
=============================================== =============== ===============
request in to decision                          6 cycles        5 cycles
request to first flit, snoop out                8 cycles        6 cycles
request to first flit, response out             8 cycles        6 cycles
request to first flit, LLC request              8 cycles        6 cycles
first LLC command beside writebacks (free port) 8 cycles        6 cycles
throughput at occupancy 32.0                    0.9997          1.0000
throughput at occupancy 60.0                    0.9997          1.0000
throughput at occupancy 64.0                    0.9997          1.0000
throughput at occupancy 96.0                    0.6664          0.6667
throughput at occupancy 128.0                   0.4998          0.5000
throughput at occupancy 192.0                   0.3332          0.3333
stride of four sets, occupancy 34.0             0.9996          1.0000
random sets, occupancy 30.0                     0.9999          1.0000
random sets, occupancy 58.0                     0.9999          1.0000
bank 0 share 1/2, occupancy 30.0                0.9997          1.0000
bank 0 share 2/3, occupancy 30.0                0.7497          0.7499
one-bank stream, occupancy 34.0                 0.4998          0.5000
bank 0 share 2/3 against the requirement        0.9997          0.7499
bank 0 share 3/4 against the requirement        0.9998          0.6667
bank 0 share 8/9 against the requirement        0.9998          0.5625
runs of 20 and 20, against the requirement      0.9997          0.8894
one-bank stream against the requirement         0.9998          0.5000
longest acknowledgement delay, any test         511 cycles      448 cycles
=============================================== =============== ===============

Long random regression
----------------------

``make regress`` runs the random, ECC, mode, reset and suite tests of the
top-level harness on many seeds, outside CI. It builds the harness under
Verilator into a folder of its own (``build/regress-obj``), runs every test on
every seed ``JOBS`` at a time with a limit of ``REGRESS_TIMEOUT`` (3,600)
seconds each, and ends with a count of passed and failed runs. A run passes
only with exit status 0, a ``TEST PASSED`` line, no ``TEST FAILED``, a
``SLICE`` line (see Top-level harness) and an ``ACK longest_delay=<N>`` line.
The harness prints the latter beside the former, with the longest
acknowledgement delay over every test of the run. The regression keeps the largest of the three figures
over every run and prints them, with the run that gave them, above its count.
It also prints the sum of the largest delay and the largest
``rsp_in_to_screen_max``, which bounds the time from any snoop or grant to the
screening of its answer. The runs go seed by seed, every test on one seed
before the next seed, so a regression stopped early has run every test on the
same seeds.

``REGRESS_TESTS`` and ``REGRESS_SEEDS`` choose the tests and seeds::

    make regress JOBS=8
    make regress REGRESS_TESTS=top_ecc_random REGRESS_SEEDS="101 102"

The seeds are 101 to 150, none of which CI runs. ``top_random`` issues 50,000
operations over 40 sets (``+operations=50000 +sets=40``), against 4,000 over
10 in ``make test``, and ``top_ecc_random`` issues 20,000 over 48 sets, both
with hostile messages at 1%. The mode, reset and six suite tests run at their
own length.

The regression was run with ``make regress JOBS=8`` on the RTL and harness of
this release. It took 1,572 seconds for 500 runs, and every run passed.

================== ====== ====== ======
Test               Runs   Passed Failed
================== ====== ====== ======
top_random         50     50     0
top_ecc_random     50     50     0
top_modes          50     50     0
top_reset          50     50     0
top_suite_r1       50     50     0
top_suite_r2       50     50     0
top_suite_r4       50     50     0
top_suite_r16      50     50     0
top_suite_hash     50     50     0
top_suite_nolazy   50     50     0
================== ====== ====== ======

The largest figures over the 500 runs were as follows.

====================================== ========== ===============================
Figure                                 Largest    Run
====================================== ========== ===============================
longest acknowledgement delay          420 cycles ``top_ecc_random`` seed 139
``rsp_in_to_screen_max``               12 cycles  ``top_random`` seed 126
``rsp_in_stall_max``                   9 cycles   ``top_random`` seed 126
delay plus ``rsp_in_to_screen_max``    432 cycles 511 allowed
====================================== ========== ===============================

The run before it, on the RTL before the deeper write buffer and the APB
sampling over reset, failed 13 runs of ``top_ecc_random`` through a fault of
the reference model. A lookup that reads a lost key and a lost body while
nearly every tracker is in use parks and changes nothing, and the
specification ("Error log") counts two errors for it, but the model logged the
second only for a lookup that also recovered the body. The model now counts
both, and a case of ``model_ref`` parks such a lookup.

An earlier run of the regression passed 447 of 500 runs. In 40 of the
failed runs an acknowledgement was taken 512 to 633 cycles after its snoop or
grant. The time was spent in the harness, at its response port, which served
messages in order of arrival. It queues up to about 100 messages in
``top_random`` and 250 in ``top_ecc_random``, behind the answers to
recoveries, so a slow core's CompAck waited there past the bound. The
harness now keeps every acknowledgement within its budget (see
Acknowledgement budget). The other 13 were runs of ``top_ecc_random`` that
counted fewer complete recoveries than lost bodies seen. The harness's
recovery watch kept a finished recovery under its tracker and generation and
counted every later answer under that pair, so a region eviction that took the
same pair again raised the count of answers. The watch now counts an answer
only while its recovery awaits answers and only when it echoes the recovery's
address and mask.

A run of ``top_ecc_random`` alone, before that, found two faults, both fixed
(design review, "Long random regression"). One was a region recovery that took
a block from a sharer that a block entry still named, so an Upgrade got GrantM
without data. It is now covered by ``ecc_region_tracked`` in
``top_ecc_recovery``.

Formal proofs
-------------

SymbiYosys proves properties of ``bzd_tracker`` at two sizes. The first six
tasks below run at the size that ``SIZE`` selects, which is the full size of the package
(64 trackers, 128-bit pending bitmaps, 32 retry entries) unless you give
another. Lock exclusion and the acknowledgement count are also proved for
every reachable state by k-induction at the proof size of ``rtl/sizes.mk``
(8 cores, 8 trackers, 64 sets, 4 retry entries), whatever ``SIZE`` gives. A
harness (``dv/formal/sby/bzd_tracker_fv.sv``) instantiates the unit and plays
the lookup pipeline against it. One property module per group is bound into
the harness, and ``dv/formal/sby/bzd_tracker.sby`` holds one task per group.
The proofs read the unit's files unchanged.

Running the proofs
^^^^^^^^^^^^^^^^^^

====================== =====================================================
Command                Runs
====================== =====================================================
``make formal``        every proof and every planted fault below
``make formal-ci``     the same runs as CI runs them, as many at a time as
                       ``FORMAL_JOBS`` gives (CI sets it, see Continuous
                       integration)
====================== =====================================================

The bounded ``locks`` and ``count`` proofs at the full size are the long runs.
CI runs them too, beside the induction proofs at the proof size.

Each run prints a ``START`` and a ``DONE`` line, and the target ends with a
summary of every run (result, whether it is full or bounded, its depth and its
time in seconds) and its own total time. The ``_ind`` runs, ``life`` and
the ``-proof`` faults are at the proof size. The exit status is not zero when a proof
fails or gives no answer, when a planted fault is not caught, or when a tool
is missing. ``FORMAL_JOBS`` (8) sets the runs in parallel and
``FORMAL_TIME_LIMIT`` (2,400 seconds) limits each run. The logs and
counterexamples of a run are in ``build/formal/RUN/``.

The solver is bitwuzla through the SMT engine of SymbiYosys. Yices was tried
first and returned counterexamples that a replay of their own witness in the
Yosys simulator contradicted, so it is not used.

Harness and assumptions
^^^^^^^^^^^^^^^^^^^^^^^

The harness issues at most one lookup per cycle, either the oldest ready retry
entry or a new request, and carries it from S1 to S5. Response in (the early
mark included), the snoop reports on ``sent``, the two follow-up sinks, the
region size, the request fields and the allocation fields are unconstrained
except by the following contracts from the microarchitecture notes.

* Reset is asserted in the first cycle only.
* A new request issues only when the free retry entries exceed the new
  requests in S2 to S5, so its park always finds an entry.
* The S3 search result and every allocation made while the lookup is in S2 to
  S4 mark it as a conflict, as the lock broadcast does. A lookup with a
  conflict parks. Any lookup may also park without one.
* Slot 0 is a request tracker on the lookup's own block, or a recovery, which
  a lookup may start whatever the locks, with no follow-up and no CompAck, and
  whose lookup then parks and allocates nothing else. Slot 1 is used only
  with a request in slot 0, holds a block victim or a region victim with the
  lock grain of its kind, no follow-up and no CompAck, and never locks the
  request's own block. An allocation takes no more trackers than
  ``free_count`` shows.
* A victim lock is taken only where the way locks allow it (a block without a
  block lock, and a region without a victim of the same owner).
* Every allocation's count equals its pending targets (cores, or blocks of a
  region victim).
* The region size is at most 16 blocks and changes only while the unit is idle
  and no lookup is in flight.
* A re-park carries the entry's own request, and a new park carries a request
  equal to no outstanding one, because a requester never reuses a transaction
  id before completion.

The snoop reports are free in every cycle, so they may name any tracker,
generation, core and mask, whether or not such a snoop was sent. The proofs
therefore hold for every order and timing of reports that the snoop port can
produce.

Each proof also frees signals that its properties do not depend on (cut
points), which only adds behaviour. The lock and wake-up proofs let any active
tracker retire at any time, the count and acknowledgement proofs free the retry
queue outputs and the search result, and the retry proof frees the tracker pool
outputs and the search result.

Properties
^^^^^^^^^^

A bounded proof of depth N checks cycles 0 to N-1, where cycle 0 is the reset
cycle. The first lookup issues in cycle 1 and reaches S5 in cycle 5. A proof by
k-induction holds in every reachable state, so it covers every number of
tracker lifetimes.

============= ====================================================== ====================
Task          Property                                               Scope
============= ====================================================== ====================
``locks``     Apart from recoveries, at most one active block lock   13 cycles
              on any block, and at most one region victim lock per
              owner. No request tracker younger than an active
              recovery locks one of the recovery's blocks. Block,
              owner and recovery are chosen freely for the trace,
              and only recoveries that lock the chosen block are
              started.
``hold``      The hold of a chosen recovery is set while an older    10 cycles
              tracker whose lock shares a block with it is active,
              and is set otherwise only in the cycle after its
              allocation or after such a tracker was last active.
``count``     For any tracker, a count decrements only when it is    12 cycles, snooped
              not zero and exactly once per accepted InvAck or       cores 0 to 7
              FwdAck. Once zero it stays zero, and the tracker
              retires only at zero. Pending bits clear as the
              screening table says. The follow-up is sent once,
              after zero, on its own channel with the tracker's
              fields and generation, only when owed (ReadSend,
              GrantM, or a forward whose FwdAck had ``data_sent``
              0). A retired tracker had its CompAck when expected.
``ack``       For any tracker, an acknowledgement or data message    full proof,
              is accepted exactly when it is valid, ready, not       k-induction of
              marked early, the tracker is active with the same      depth 2
              generation, and the screening table awaits it, snoop
              reports included. A block victim awaits a zero mask
              until a BackInv is reported for it and its own bit
              after. The property collects that tracker's reports
              itself. An accepted InvAck, FwdAck or CompAck offered
              again during the same use of any tracker is rejected.
``retry``     A new park always finds an entry, free plus used       17 cycles
              entries equal 32, and the free count equals the
              parked requests not yet decided. A watched request
              stays in exactly one entry until it is decided, is
              issued only while parked, and never appears again
              after its decision. A second request parked after it
              is never issued while the first is ready.
``progress``  No entry waits for two consecutive cycles while its    20 cycles
              condition holds (its tracker and generation not
              active, no active tracker in its set, or at least two
              free trackers).
``locks_ind`` The ``locks`` properties at the proof size, with the   full proof,
              lemmas below.                                          k-induction of
                                                                     depth 2
``count_ind`` The ``count`` properties at the proof size, over all   full proof,
              8 cores, with the lemmas below.                        k-induction of
                                                                     depth 2
``life``      A cover at the proof size: a chosen tracker is         cover, 24 cycles
              allocated a third time after two whole uses, each
              allocated with a count, snooped, counted to zero by
              an accepted InvAck or FwdAck, and retired. The count
              properties are asserted along the trace.
============= ====================================================== ====================

The full-size count proof keeps the snooped cores of every allocation among
cores 0 to 7. Every core's pending bit and acknowledgement take the same path,
and with 128 possible targets the tenth cycle alone took the solver 7 minutes.
At the proof size there are 8 cores, so no limit applies. The acknowledgement
proof covers all 128 cores.

The induction proofs rest on lemmas, which are asserted in the same tasks and
proved with them. They are written on the unit's own state and on the lookups
that the harness holds in S2 to S5.

================================================= ==========================
Lemma                                             Concurrent assertion
================================================= ==========================
``free_count`` equals the inactive trackers       ``a_free_count``
Every active tracker's region is at most 16       ``a_rlog_legal``
blocks
The search key of S2 is the address of the        none, harness only
lookup in S2
No active lock covers the block of a lookup in    none, harness only
S3 to S5 that is not marked as a conflict (in S3,
neither the search result)
The count equals the pending cores, or pending    ``a_count_pending``
blocks of a region victim
``compack_due`` is set exactly while an expected  ``a_compack_flag``
CompAck has not been accepted
The pool's ``data_sent`` equals that of the last  ``a_data_sent_flag``
accepted FwdAck
No follow-up is pending, waiting in a register    ``a_follow_not_before_zero``
or sent while the count is not zero
A pending or registered follow-up is owed, not    ``a_follow_in_flight``
sent yet, and in one place only
At zero with nothing pending or registered, the   ``a_follow_settled``
follow-up was sent exactly when owed
A registered ReadSend or GrantM carries its       ``a_llc_fields``,
tracker's fields and generation                   ``a_rsp_fields``,
                                                  ``a_llc_live``,
                                                  ``a_rsp_live``
================================================= ==========================

The two harness lemmas describe the lookup pipeline, which the harness stands
in for, so the tracker checker has nothing to bind them to.

The lock exclusion, the count and follow-up properties, the acknowledgement
table, retry entry conservation, the age order and the wake bound are also
concurrent assertions in ``bzd_tracker_chk`` and ``bzd_retry_queue_chk``, and
run in every simulation of the unit and the top level. The checker computes the
screening table from its own copy of the snoop reports. The duplicate check
and the watched-request properties of the retry proof have no concurrent form,
because each follows one message or request that the proof chooses freely.

Planted faults
^^^^^^^^^^^^^^

Each proof is shown able to fail. ``make formal`` applies one line below to a
copy of the unit and runs the proof on it, and the run passes only when the
proof fails. The lock, count, retry and wake-up faults use the bounded task of
their proof. The acknowledgement faults use ``ack_bmc``, a bounded task of 8
cycles. A failed induction step leaves a task undecided rather than failed, so
the lock and count faults are also run at the proof size on the bounded tasks
of the same properties and lemmas (``fault-locks-proof`` and
``fault-count-proof``).

The step is the cycle of the first failed assertion, counted from the reset
cycle as step 0.

===================== ===================== ========================================= ==================================
Run                   File                  Faulty line                               Caught
===================== ===================== ========================================= ==================================
``fault-locks``       bzd_tracker_search.sv ``block_match`` requires ``region_lock``  step 7, lock on the block of an
                                                                                      unmarked lookup (lemma)
``fault-count``       bzd_tracker_screen.sv an accepted FwdData also decrements       step 8, count steps down
``fault-ack``         bzd_tracker_screen.sv ``entry_live`` ignores the generation     step 6, late ack accepted
``fault-ack_sent``    bzd_tracker_screen.sv a request tracker ignores ``sent_cores``  step 6, ack accepted before
                                                                                      its snoop
``fault-hold``        bzd_tracker_hold.sv   the overlap ignores the older lock's size step 8, hold clear while blocked
``fault-retry``       bzd_retry_queue.sv    a new entry's older set is ``~used``      step 7, issued entry not in flight
``fault-progress``    bzd_retry_queue.sv    a set wake also needs the tracker id      step 8, entry still waits
``fault-locks-proof`` bzd_tracker_search.sv as ``fault-locks``, at the proof size     step 7, as ``fault-locks``
``fault-count-proof`` bzd_tracker_screen.sv as ``fault-count``, at the proof size     step 8, count steps down
===================== ===================== ========================================= ==================================

Results
^^^^^^^

``make formal`` gave the results below with three runs at a time
(``FORMAL_JOBS=3``) on a machine whose load average stayed near 30 on 8
cores, so most times are several times those of an idle machine (the ``hold``
proof took 97 seconds on a lighter load and 412 here). That run read the unit
before the error log record of the screen gained its way and region fields, a
change that no property reads. The runs at the proof size were then repeated
on the unit with that change, at a load average near 10, and the table gives
those times (the first run took 387 seconds for ``locks_ind``, 95 for
``count_ind`` and 22 for ``life``). The whole target took 3,086 seconds and
failed only on the full-size ``locks`` run. ``make formal-ci`` was not run as
a whole.

===================== ======== ========================== =========
Run                   Result   Scope                      Seconds
===================== ======== ========================== =========
locks_ind             pass     full, k-induction 2        48
count_ind             pass     full, k-induction 2        13
life                  reached  cover, step 14             18
locks                 none     bounded, 12 of 13 cycles   1,800
hold                  pass     bounded, 10 cycles         412
count                 pass     bounded, 12 cycles         1,143
ack                   pass     full, k-induction 2        505
retry                 pass     bounded, 17 cycles         992
progress              pass     bounded, 20 cycles         745
fault-locks           caught   bounded, 13 cycles         550
fault-hold            caught   bounded, 10 cycles         410
fault-count           caught   bounded, 12 cycles         498
fault-ack             caught   bounded, 8 cycles          204
fault-ack_sent        caught   bounded, 8 cycles          237
fault-retry           caught   bounded, 17 cycles         206
fault-progress        caught   bounded, 20 cycles         359
fault-locks-proof     caught   bounded, 13 cycles         14
fault-count-proof     caught   bounded, 12 cycles         13
===================== ======== ========================== =========

The ``life`` cover shows that the harness lets one tracker go through two
whole uses and start a third within steps 0 to 14, so the assumptions of the
induction proofs do not rule out whole tracker lifetimes.

The full-size ``locks`` run checked cycles 0 to 11 and gave no answer for
cycle 12 within its 1,800 seconds, so the run failed and ``make formal``
exited with a failure. It reached 13 cycles in 417 seconds on a lighter
load. Before recovery joined the harness it reached 16 cycles. With
recoveries that may start over any lock, depth 16 gave no answer within 1,800
seconds on a loaded machine, so the task is bounded at 13 cycles. The lock
properties themselves are proved for every reachable state at the proof size.

Limits
^^^^^^

At the full size only the acknowledgement screen has a full proof. For the
other groups, k-induction at full size was tried with lemmas on the search
key, the lookups in flight, the free count, the pending bitmaps and the age
matrix, with bitwuzla, boolector and ABC's PDR. None finished within 10
minutes, and bounded runs of btormc and of ABC reached fewer cycles than
bitwuzla in the same time. The lemmas that close the induction at the proof
size have not been tried at the full size. The induction proofs of lock
exclusion and the count hold at the proof size only. The unit's logic is the
same at every size (only vector widths change), but the proofs do not cover
the full size.

The hold, retry and progress properties have no induction proof at either
size.

A generation repeats after 256 allocations of one tracker, so an
acknowledgement delayed that long can be accepted by a later use. The
duplicate check therefore covers only the use that accepted the original.

Gate-level simulation
---------------------

``make gls`` runs two tests on the netlist that ``make synth`` wrote
(``build/synth/bzd_top.v``, or the file that ``GLS_NETLIST`` names). Both use
the ASAP7 cell models of the flow, read where the flow keeps them, and the
macro models of ``rtl/sim``. A missing netlist fails the target. It is not part
of CI, because the harness test alone builds for about five minutes.

======================= ============================= ============================================
Test                    Simulation                    What must happen
======================= ============================= ============================================
``gls_reset``           simulator, four states, every ``rst_n`` is low for two cycles, and in the
                        register and macro word at X, second the outputs that the specification
                        cell timing off, one run      holds low in reset are 0. For 800 cycles
                                                      from the end of reset every control output
                                                      is 0 or 1. ID reads 0x425A4401 in the first
                                                      cycle after reset, and STATUS is read every
                                                      16 cycles, each with ``pready`` 1,
                                                      ``pslverr`` 0 and known data.
                                                      ``req_in_ready`` stays low for the 256
                                                      cycles of the reset walk and rises before
                                                      the end. A GetS to the empty directory
                                                      gets a ReadSend E for its requester with
                                                      generation 1 within 8 cycles, with every
                                                      field known.
``gls_top_directed``    simulator, two states from    the six cases of ``top_directed`` pass with
                        random values, seed 1, as in  the netlist on the harness ports, and every
                        ``make test``                 output of the netlist equals that of the
                                                      design in every cycle after reset
======================= ============================= ============================================

The control outputs are ``req_in_ready``, ``rsp_in_ready``, ``llc_rsp_ready``,
the valid, head and tail outputs of snoop out and response out,
``llc_req_valid``, ``pready``, ``pslverr`` and ``irq``. The slice has no
credit-return output, since the credits of snoop out and response out flow
into it. Flits and LLC commands must also be known while their valid is high.
The macro models leave their contents at X in this test because it defines
``BZD_MACRO_START_X``, so a read of a word that the reset walk has not yet
written would show.

The harness feeds the reference model from the lookup trace that
``bzd_trace_mon`` takes inside ``bzd_lookup``, and the netlist does not keep
that signal. In ``gls_top_directed`` the design therefore runs beside the
netlist (``dv/gls/bzd_gls_pair.sv``) on the same inputs and supplies the trace,
while the netlist drives every port that the harness sees. The pair compares
the control outputs of the two in every cycle after reset, the flits and LLC
commands while they are valid and ``prdata`` in every access phase, and stops
the run with ``$error`` at the first difference. The netlist's modules are
renamed ``bzd_gls_*`` in a copy under ``build/gls`` so that both elaborate
together.

Results
^^^^^^^

``make gls`` gave the results below on the full-size balanced netlist of
``make synth`` (457,212 cells) for the RTL of this release, with
``BUILD_JOBS=2``, on 8 shared cores.

==================== ======== ========================================= ===========
Test                 Result   Figures                                   Time
==================== ======== ========================================= ===========
``gls_reset``        pass     ``req_in_ready`` high from cycle 256      5 s, build
                              after reset, ReadSend 6 cycles after the  and run
                              GetS, 24 APB reads, 800 cycles checked
``gls_top_directed`` pass     six cases, seed 1, no difference from     87 s build,
                              the design                                110 s run
==================== ======== ========================================= ===========

The whole target took 3 minutes 22 seconds.

On an earlier netlist, the build of the pair also ran two other groups with
seed 1. ``top_registers`` passed in 438 seconds and ``top_reset``, with resets
in mid-traffic and inside messages, passed in 596 seconds, both with no
difference from the design. They have not been run on the netlist of this
release.

Two planted faults show that the checks can fail. With the reset left out of
a copy of ``tb_bzd_gls_reset``, the four-state run of the RTL reports unknown
outputs from the first cycle after the start (8,282 errors). In a copy of the
renamed netlist in which the NOR2 that drives ``irq`` became an OR2, the pair
stopped at the first cycle after reset with ``irq is 0x1, design 0x0``, and
the harness reported an output active in reset.

Limits
^^^^^^

The netlist is simulated with zero delays, since the cell models' specify
blocks are off and no SDF is read, so these tests check function and the
known state after reset, not timing. ``gls_top_directed`` runs one seed of one
group under the simulator only, in two states, and it depends on the design
for the lookup trace, so a netlist fault that changed only that trace would
show as a difference at the ports or not at all. ``gls_reset`` sends a single
request. The reduced-size netlists of layout have not been simulated.
