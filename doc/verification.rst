Verification
============

Every test is self-checking and runs twice, once under the simulator and once
under Verilator, from the same testbench. The simulator runs four-state logic
from unknown values, while Verilator runs two-state logic from random values,
so a test sees both starting conditions. The simulator and its commands are
described in ``tools/README.rst``.

Running the tests
-----------------

You run everything from the repository root.

====================  ==========================================================
Command               What it does
====================  ==========================================================
``make ci``           ``lint``, ``elab`` and ``test`` in that order, as CI runs them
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
``make clean``        removes ``build/``
====================  ==========================================================

``make -j`` runs tests in parallel. ``SEEDS="1 2 3"`` replaces the seeds of
every test, and ``TEST_TIMEOUT`` (in seconds, 900 by default) limits each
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

=====================  ===========================================================
Variable               Meaning
=====================  ===========================================================
``TESTS += NAME``      declares the test. Names must be unique, so begin them
                       with the unit (``tracker_retry``).
``NAME_TOP``           the testbench module, or for a C++ harness the Verilated
                       top module
``NAME_SOURCES``       SystemVerilog files and ``-f`` lists, with paths from the
                       repository root, in compile order
``NAME_CPP``           C++ harness files. A test that sets it is built as a
                       harness and gets no timing support.
``NAME_FLAGS``         options for both compilers, such as ``-GDEPTH=8``,
                       ``-DNAME`` or ``-Idv/model``
``NAME_ARGS``          plusargs for the run, such as ``+cycles=20000``
``NAME_SEEDS``         the seeds to run (``1`` when unset)
=====================  ===========================================================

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
runs constrained random traffic in five phases (short acknowledgements, long
ones, a reset in mid-traffic with an acknowledgement in the first cycle after
it, one hot set, and 3% hostile acknowledgements with a slow follow-up sink).
``+test=directed`` or ``+test=random`` runs one half, ``+cycles=N`` sets the
random length and ``+verbose`` prints every model event.

================================= ==================================================
Directed case                     What must happen
================================= ==================================================
CompAck before FwdAck             both accepted, retirement only after the second
FwdAck with and without data      ReadSend with the forward's grant only for
                                  ``data_sent`` 0
Inv follow-ups, random ready      ReadSend M or GrantM only after the last InvAck,
                                  held until taken
acknowledgements never asked for  rejected, counted and logged (type 6)
duplicate InvAck after reuse      the old generation is rejected and the new use
                                  still waits for that core
region and block victims          region acks only from the owner and only for
                                  pending blocks
recovery                          retirement after the 128th InvAck
park behind a retired tracker     ready at once for gaps of 0 to 4 cycles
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

The rates below were measured on the simulator with seed 1.

============================================== ===================
Stream                                         Result
============================================== ===================
32 conflict-free lookups to one set            1.00 per cycle
48 lookups to different sets of one bank       0.55 per cycle
24 lookups beside 30 parked retry entries      58 cycles
============================================== ===================
