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
