Timing
======

The slice is synthesized as a whole at the ASAP7 slow corner and timed against
one clock of 2.78 ns (360 MHz). The seven units are kept as modules of their
own but are optimized with the timing of the whole design, so every path is
timed from end to end and its cells are still counted against their unit.

Setup
-----

============================ ===================================================
Item                         Setting
============================ ===================================================
Cells                        ASAP7 7.5-track RVT, slow corner (SS), NLDM
Hold corner                  ASAP7 RVT, fast corner (FF)
Clock                        ``clk``, 2780 ps, ideal before layout
Input delays                 25% of the period (max), 50 ps (min), on every
                             input but ``clk``, the reset included
Output delays                25% of the period (max), -20 ps (min)
Timing exceptions            none
Way banks                    ``fakeram7_256x256``, 64 instances
Pseudo-LRU arrays            ``fakeregfile_128x64``, 2 instances
Constraints                  ``syn/bzd.sdc``
============================ ===================================================

The RAM wrappers in ``rtl/lib`` map every array over 4,096 bits to a macro, and
synthesis keeps each macro as a black box timed by its Liberty model. Both
macro models give 218 ps from clock to read data and a 50 ps setup and hold
time on every input. The macro libraries time in nanoseconds and the cell
libraries in picoseconds, so the cell libraries are read first and set the
unit.

The reset is synchronous and is timed like any other input. It fans out to
every control register, and synthesis leaves its buffer tree to layout.

Setup is judged by the layout estimate of the synthesis tool, which places the
cells roughly, loads each net with its estimated wire, and adds the clock tree
and the port buffers that layout will build. The check of ``make synth`` holds
this figure, and every path that the estimate lists, to zero or better. The
per-unit paths below also come from a second timer that takes ideal clocks and
wires by fan-out before any buffering. That timer is pessimistic on wide nets,
so its figures are printed for reading and are not held to zero.

Hold is timed with ideal clocks at the fast corner on the synthesized netlist,
and the check holds it to zero or better.

Running it
----------

``make synth`` synthesizes ``bzd_top`` from ``rtl/bzd.f``, times hold, checks
the reports and prints the summary as it runs. It writes the netlist
(``build/synth/bzd_top.v``), the reports and ``build/synth/summary.txt``. It
fails when a report is missing or empty, a macro count differs from the
expected 64 and 2, the clock is out of reach, the estimate shows negative
setup slack on any listed path, or any hold slack is negative.
``make synth-check`` repeats the check on the last reports.

A balanced build spends spare time on area, so the worst paths of the netlist
all end near zero slack whatever their depth. To see how much margin a path
really has, build for speed into a folder of its own::

    make synth SYNTH_GOAL=speed SYNTH_DIR=build/synth/speed

That build aims at the shortest period that the design can reach and lists the
paths that set it. It takes longer than the balanced build.

Results
-------

The balanced figures below were measured by ``make synth`` at full size with
``JOBS=3`` on the RTL of this release. The run took about 3.5 minutes while a
layout and tests ran beside it. The speed build of the same RTL, with
``SYNTH_GOAL=speed`` and ``JOBS=3``, took 6 minutes beside a layout and gave
538,881 cells and 252,534 um2 with 78,821 flip-flops and 66 macros.

========= ============== ========= ============== ============
Unit      Module         Cells     Area (um2)     Flip-flops
========= ============== ========= ============== ============
ingress   bzd_ingress       33,757        4,931.5        9,217
dirarray  bzd_dirarray     205,844      205,970.2       14,989
lookup    bzd_lookup        40,867        5,494.6        6,802
tracker   bzd_tracker      163,096       23,339.5       34,336
protocol  bzd_protocol      29,017        4,075.6        6,982
evict     bzd_evict         34,520        4,590.6        5,609
csr       bzd_csr            4,032          558.6          886
total                      511,141      248,961.0       78,821
========= ============== ========= ============== ============

The dirarray area includes the macros, which take 176,671 um2 of the total.
Most of the dirarray flip-flops hold the 64 lane entries of the write buffer
(16 records of 4 lanes) and the codewords and syndromes that S2 registers for
S3. The tracker holds 8,192 flip-flops for the per-core record of snoops that
have left, which screens the answers of every tracker, and 4,096 for the
recovery hold, which records for each recovery the older trackers that lock
its blocks.

=================================== ============ =====================
Figure                              Value        Make target
=================================== ============ =====================
fakeram7_256x256 macros             64           ``synth``
fakeregfile_128x64 macros           2            ``synth``
Setup slack, layout estimate        0 ps         ``synth``
Worst hold slack, fast corner       +15.6 ps     ``synth``
Shortest period, speed build        1,713 ps     ``synth`` (``SYNTH_GOAL=speed``)
=================================== ============ =====================

By the layout estimate the latest path is the S4 loop from the S5 record back
to the S5 record (depth 37, 0 ps). It is followed by the response output from
the entry count of the request-in Error queue (depth 29, +63.0 ps). Both are
within 100 ps of the clock and are the paths to watch at layout.

No path fails at 2.78 ns. The balanced build has spent the slack of the S4
loop on area, and built for speed the design has 1,067 ps to spare by the
layout estimate.

Worst paths
-----------

The table lists the worst path into each unit by ideal clocks in the balanced
netlist, and the slack of the unit's worst path in the speed build, which can
be another path. Both columns come from the runs above. Depth counts the logic
cells between the launching and the capturing register. A path into a unit can
start in another.

========= ================================================ ====== ========= =========
Unit      Worst path, balanced netlist                     Depth  Balanced  Speed
========= ================================================ ====== ========= =========
ingress   ``req_in_head`` to the write pointer of the      16     -61.5 ps  +637.7 ps
          Error queue of request in
dirarray  state of a retry-queue entry in the tracker to   31     -14.4 ps  +727.0 ps
          the free-record count of the write buffer
lookup    S5 record, through the S4 bypass and the         37     -72.0 ps  +583.3 ps
          decision table, back to the S5 record
          (the S4 loop)
tracker   read pointer of the response-in event queue to   31     -218.9 ps +587.5 ps
          a tracker record (acknowledgement screening)
protocol  tracker active map, through the free-tracker     43     +68.8 ps  +599.5 ps
          search, to the snoop queue
evict     new-recovery flag of the recovery hold in the    47     -396.7 ps +566.0 ps
          tracker to the priority mask of the pacer's
          arbiter
csr       ``paddr``, through the write decode and the      37     -53.3 ps  +478.2 ps
          counter adder, to the error count
outputs   entry count of the LLC queue of the protocol     25     +312.9 ps +765.3 ps
          to ``llc_req_data``
========= ================================================ ====== ========= =========

The negative balanced figures are not misses. These paths are built as long
chains to save area, because the layout estimate gives them time, and the
ideal-clock timer loads their wide nets without the buffers that layout adds.
The same units have 0.48 ns to 0.73 ns of margin by ideal clocks in the speed
build.

The layout estimate lists the latest paths of each kind. In the balanced
netlist these are the following.

==================================== ================================ ====== =========
Start                                End                              Depth  Slack
==================================== ================================ ====== =========
lookup S5 record                     lookup S5 record                 37     0 ps
request-in Error queue entry count   ``rsp_out_flit``                 29     +63.0 ps
``rst_n``                            write-buffer free-record count   23     +148.1 ps
``rst_n``                            way macro address                17     +198.1 ps
``rst_n``                            ``rsp_out_flit``                 9      +209.1 ps
==================================== ================================ ====== =========

In the speed build the S4 loop sets the period, with 0 ps at 1,713 ps and
depth 42, from the S5 record through the bypass and the decision table back to
the S5 record. It is followed by the snoop output from the descriptor lock of
the snoop port (+50.3 ps, depth 22), the response output from the read pointer
of the request-in Error queue (+53.7 ps, depth 18), the csr event counters
from ``paddr`` (+178.5 ps, depth 34), and the outputs from the reset
(+243.6 ps to ``irq`` and more).

The worst hold path runs from the interrupt register of the error log to
``irq`` and meets by 15.6 ps with ideal clocks. Inside the dirarray the worst
hold path runs from the S5 record through two cells into a pseudo-LRU macro
(+26.2 ps), so every macro input of the array, the write data of the way
macros included, meets its 50 ps hold time by at least that much. Layout must
still balance the clock to the macros against the write-buffer registers, and
the hold repair of layout covers what remains.

Paths for RTL work
------------------

No path fails at synthesis. The paths below are the ones within 100 ps of the
clock in the balanced netlist by the layout estimate, the ones that set the
period of the speed build, and the ones that are negative by ideal clocks.
Most cross a unit boundary, drive a port combinationally or fan out to macros
across the die, which is where layout adds the most wire on a die of about
680 um. Each fix keeps the stated latency unless the entry says otherwise.

#. S4 decision loop (lookup, protocol, evict). From the S5 record of the
   previous decision (``decided``, victim and lock ways) through the S4 bypass
   and patched compare, the classification, the decision table in
   ``bzd_proto_decide``, the tracker shortage test, the victim choice in
   ``bzd_evict``, the new-way choice and the pseudo-LRU touch encoder, back to
   the S5 record. It is the latest path of the balanced build by the layout
   estimate (0 ps at depth 37), and it sets the period of the speed build (0
   ps at 1,713 ps, depth 42). The loop runs from lookup into protocol, back
   into lookup, into evict and back into lookup. Fixes:

   * Evaluate the decision table in parallel on the S3 entries and on the
     entries that the two previous decisions wrote, for each of the four
     classifications (block hit, region hit, same-owner extension, miss).
     Both sets of entries are in registers at the start of S4, so the patch
     and the patched classification then only select one result, one-hot,
     instead of feeding the table.
   * Count the snoop targets of each of those four results in the same
     parallel step, so that the acknowledgement count is selected with the
     result instead of being counted after the table.
   * Carry the touch way one-hot into S5 and encode it there, so the 16-to-4
     encoder leaves the loop.
   * Compute the shortage flags at S3 for zero, one and two allocations ahead,
     and let S4 select by the allocations of the decision in S5.
   * Keep the decision table next to the lookup in the floorplan, or
     instantiate ``bzd_proto_decide`` inside ``bzd_lookup``. The second moves
     the table across a unit boundary and needs an architecture review.

#. Snoop output port (protocol). From the port's descriptor lock, the snoop
   queue count or the paced BackInv offer of the evict pacer, through the
   round-robin grant, the descriptor select, the lowest-target search over the
   128-bit target map, the target encoder, the header build and the credit
   test, to ``snp_out_flit``. In the speed build the branch from the
   descriptor lock gives +50.3 ps at depth 22 by the layout estimate. In the
   balanced build it is not among the latest paths. The output delay leaves
   75% of the cycle for this path. To fix it, keep the next target of the
   granted descriptor registered (one-hot and encoded), updated at each send
   from the remaining targets, and register the port outputs. An output
   register adds one cycle to the first snoop flit, which the spare cycle of
   the 8-cycle budget covers.

#. Response output port (protocol). From the port's descriptor lock and the
   ingress Error queue, through the round-robin choice among decisions,
   follow-ups and Errors, to ``rsp_out_flit``. Balanced +63.0 ps at depth 29
   by the layout estimate, from the entry count of the request-in Error
   queue, and +53.7 ps in the speed build (depth 18, from the read pointer of
   the same queue). As for the snoop port, arbitrate from registered
   non-empty flags and register the port outputs.

#. Write-buffer drain to the way macros (dirarray). From the registered
   drain pick of a bank, through the record select and the lane-to-way
   select, to the write data of the 16 macros of that bank. It is not among
   the latest paths of the layout estimate in either build, but its time goes
   mostly into the wires from the buffer to macros spread over the die. If
   layout makes it critical, register the selected record once per group of
   ways beside their macros. The macro then writes one cycle after the record
   leaves the buffer, so its slot must stay free of new captures, and
   selectable by the patch, for one cycle more.

#. Free-tracker search into the S5 payloads (tracker, lookup, evict,
   protocol). From the tracker active map through the search for the first two
   free trackers (``alloc_tid``), the eviction record of the lookup and the
   snoop message, to the pacer's pending-block map (decoded by tracker id) and
   to the snoop queue. It is the worst path into the protocol by ideal clocks
   in the balanced build (+68.8 ps at depth 43, to the snoop queue), and in
   the speed build it is the worst path into the protocol (+599.5 ps) and
   into the evict unit (+566.0 ps, to the pending-block map). The layout
   estimate does not list it in either build. To fix it, register the next
   two free tracker ids one cycle ahead, and remove the ids that an
   allocation takes in the same cycle with a one-hot mask, so S5 reads
   registers.

#. Tracker follow-up and retire arbiters (tracker). From tracker state through
   the follow-up and retire request vectors into the 64-way round-robin
   arbiters, whose grant feeds a 64-bit subtraction for the next mask. The
   BackInv pacer uses the same arbiter, and the worst path of the balanced
   netlist by ideal clocks ends in its priority mask, from the recovery hold
   of the tracker (-396.7 ps at depth 47). To fix it, register the request
   vectors, and build the 64-way arbiter in ``bzd_arb_rr`` as eight groups of
   eight with a one-hot group select and a prefix-OR mask update. The change
   to ``bzd_arb_rr`` also shortens the 64-way arbiter of the BackInv pacer. A
   registered request vector delays retirement by one cycle, which the tracker
   occupancy budget must absorb.

#. APB writes into the counters and error log (csr). From ``paddr`` through the
   register decode, the clear select in front of the 32-bit add, the add of
   the arrivals and the saturation, to the error count and the event
   counters. Balanced -53.3 ps by ideal clocks at depth 37, to the error
   count, and +178.5 ps in the speed build by the layout estimate (depth 34,
   to the event counters). The layout with the port timing model below met
   the ``paddr`` paths by +265.94 ps at the slow corner, so the following fix
   is not built. It computes the sum from the register alone and applies the
   clear in the final select (the arrivals when cleared, else the saturated
   sum), and decodes ``paddr`` in the APB setup phase into a registered
   one-hot select for the access phase.

#. Ready outputs from the inputs (ingress). ``req_in_ready`` and
   ``rsp_in_ready`` depend on the head marker and the opcode of the flit on
   offer, because a PutM or data head needs a free block buffer. These paths
   run from an input to an output, so they get only the half of the cycle
   that the two port delays leave, and the sender sees them in its own timing
   as well. To fix it, drive each ready from registered state alone, for
   example by accepting a head only while a block buffer is free, whatever
   its opcode.

The reset also runs from an input to outputs, straight to ``pready`` and
through a few cells to the other ready outputs, the valid outputs and
``irq``. It is kept combinational on purpose, so that no port accepts or
offers a transfer and ``irq`` is low from the first cycle of reset. Its worst
is +209.1 ps to ``rsp_out_flit`` (depth 9) in the balanced netlist and
+243.6 ps to ``irq`` (depth 4) in the speed build.

The SECDED trees of the directory array, the tracker and retry-queue search,
and acknowledgement screening from ``rsp_in`` to the ack accept need no work.
The worst of them, acknowledgement screening from the response-in event queue
into the tracker records, has -218.9 ps by ideal clocks in the balanced
netlist, and no path into the tracker has less than +587.5 ps in the speed
build. Two more paths are negative by ideal clocks in the balanced netlist and
need no work either, from ``req_in_head`` into the request-in Error queue
(-61.5 ps) and from the retry queue into the free-record count of the write
buffer (-14.4 ps). The layout estimate lists neither, and their units have at
least +637.7 ps and +727.0 ps in the speed build.

Layout
------

The slice is laid out at the layout size of ``rtl/sizes.mk`` rather than at
full size, because the full design (511,141 cells) is past the 40,000 cells
beyond which a block is laid out at a reduced size. The 40,000 cells decide
only that a reduced build is laid out. They are not a size that the reduced
build must reach. The layout size reduces the four size macros of the package
and keeps everything else of the full design, so every unit, every path
between units and the way banks on their macros are laid out together.

============== ========= ===========
Size macro     Full size Layout size
============== ========= ===========
Cores          128       16
Trackers       64        8
Sets           1,024     128
Retry entries  32        8
============== ========= ===========

The 16 ways, the 4 banks, the five-stage pipeline, the 256-bit way word and
the 64 ``fakeram7_256x256`` way macros are kept. At 128 sets a way bank holds
32 rows of 256 bits, which is over the 4,096-bit limit of the RAM wrapper, so
every bank stays on its macro. The pseudo-LRU array (128 entries of 15 bits)
becomes flip-flops.

The layout size synthesizes to 190,085 cells. The four macros scale the
sharer vectors, the tracker pool, the retry queue and the rows of each way
bank, but most of the cells belong to logic whose width does not depend on
them: the request and response block buffers of ``bzd_ingress`` (16 blocks of
512 bits, 33,465 cells), the 16-way datapath of ``bzd_dirarray`` (the S2 and
S3 codewords, the SECDED trees and the write buffer, 91,508 cells) and the
egress queues. A trial synthesis of an earlier RTL at 8 cores, 8 trackers and
4 retry entries (the package's floor for the last two) came to 164,068 cells,
1% fewer than the same RTL at the layout size, so the layout size keeps 16
cores and 8 retry entries. 128 sets is the smallest count that keeps the way
banks on their macros. A build near 40,000 cells would need fewer ways or
narrower buffers, and would then no longer lay out the datapath and the macro
placement of the product.

Configuration
~~~~~~~~~~~~~

============================ ===================================================
Item                         Setting
============================ ===================================================
Flow                         Stock OpenROAD flow scripts, platform ``asap7``
Configuration                ``syn/pnr/config.mk``
Constraints                  ``syn/pnr/bzd_pnr.sdc``
Netlist                      Synthesis of the layout size (``tools/``)
Corners                      ``CORNERS = WC BC``, setup and hold at both
Clock                        ``clk``, 2780 ps (360 MHz), propagated after the
                             clock tree
Port clock                   until the clock tree, ``clk_io``, virtual, ideal,
                             2780 ps. From the tree on, ``clk`` at the first
                             and last register clock pin of each corner
Input delays                 695 ps (max) and 50 ps (min) on every input but
                             ``clk``, the reset included
Output delays                695 ps (max) and -20 ps (min) on every output
Floorplan                    ``CORE_UTILIZATION`` 45, aspect ratio 1
Placement density            0.60
Macro halo                   8 um (``MACRO_PLACE_HALO``)
Timing exceptions            one, on the reset before clock tree synthesis
============================ ===================================================

Every port is timed against a register of a neighbouring tile. Those
registers sit behind a tree like this tile's own, so the launch of an input
and the capture of an output come one insertion delay after the clock edge,
and that delay differs by corner and by branch. The ports are therefore timed
from the arrival of ``clk`` at the register clock pins of this tile, as input
and output delays with a reference pin:

========================= ===============================================
Check                     Clock arrival that it counts from
========================= ===============================================
Input setup               latest register clock pin
Input hold                earliest register clock pin
Output setup              earliest register clock pin
Output hold               latest register clock pin
========================= ===============================================

Until the clock tree is built both clocks are ideal, as in synthesis, and
the ports are timed against ``clk_io``, a virtual clock of the same period.
The hook ``syn/pnr/clock_tree_timing.tcl`` runs at the start of clock tree
synthesis and moves the port delays onto the register clock pins nearest to
and farthest from the clock input, which stand in for the two ends of the tree
that is about to be built. The hook ``syn/pnr/clock_tree_ports.tcl`` runs at
the end of that step and takes the real ends of the built tree, the setup
pins from the slow corner and the hold pins from the fast corner, for the
repairs of the later steps. A delay counts from the pin's arrival at the
corner being timed, but one pin serves both corners, so the final report
times each corner again against the two ends of its own routed tree. That
report is the sign-off figure, and the two arrivals of each corner are printed
with it. The procedures and the port delays are in ``syn/pnr/port_clock.tcl``,
which the constraints and the hooks share.

The model takes the clock to reach the roots of both tiles' trees at the same
time. Skew between the roots of two tiles is not modelled.
The reset is timed as an input from clock tree synthesis on. Before that the
reset net reaches every control register with no buffer tree, so placement
would take its delay for a real path. ``bzd_pnr.sdc`` therefore sets a false
path from ``rst_n``, and the hook at the start of clock tree synthesis takes
it back, after the resizer has buffered the net. Every later step, the
final timing included, times the reset with the input delays above.

The hook ``syn/pnr/layout_report.tcl`` runs after the flow's final report. It
counts cells and macros, times setup and hold at each corner on the extracted
parasitics with the ports as above, writes the worst path of each check to
``6_layout_paths.rpt``, and lists every signal net that has two or more pins
and no wire.

Running it
~~~~~~~~~~

``make pnr`` runs four steps and stops at the first that fails, except the
report, which always runs::

    make pnr BUILD=build JOBS=4

#. ``pnr-synth`` synthesizes the layout size into ``build/pnr/synth``, as
   ``make synth`` does, and also writes the design as read and the inner
   stages of synthesis for the equivalence check.
#. ``pnr-layout`` runs the flow to its final stage in ``build/pnr/flow``.
   The flow's own log is ``build/pnr/layout.log``.
#. ``pnr-equiv`` proves the routed netlist (``6_final.v``) equal to the RTL
   of the same size. Only a proof counts as a pass, so a time-out or an
   undecided check fails.
#. ``pnr-report`` reads the reports with ``syn/pnr/report.py`` and writes
   ``build/pnr/summary.txt``.

The report fails when a report or one of its sections is missing, when any
setup or hold slack is negative at either corner, when a net is unrouted, when
the router leaves a DRC violation, or when the equivalence check did not prove
the netlists equal. Each of the four steps can also be run alone, for example
``make pnr-report`` on the last run. The tools that run each step are listed in
``tools/README.rst``.

Layout results
~~~~~~~~~~~~~~

The figures below are from one ``make pnr BUILD=... JOBS=4`` call on the RTL of
this release, with ``syn/pnr/config.mk`` and ``syn/pnr/bzd_pnr.sdc`` as they
stand. The call exited 0 while the machine's 8 cores were shared with
synthesis runs and a CI run (a load average of about 8 to 10).

=================================== ============ ============================
Figure                              Target       Measured
=================================== ============ ============================
Cells after synthesis                            190,085 (29,007 flip-flops)
Way macros (``fakeram7_256x256``)   64           64
Standard cells after layout                      272,090
Standard-cell area                               33,946.7 um2
Macro area                                       178,752 um2
Die                                              679.51 um by 679.51 um
Utilization of the core                          46.6% of 456,099 um2
Port clock, slow corner (WC)                     315.89 ps to 633.30 ps
Port clock, fast corner (BC)                     200.23 ps to 377.82 ps
Setup worst slack, slow corner (WC) 0 ps or more +265.94 ps, TNS 0
Hold worst slack, slow corner (WC)  0 ps or more +43.14 ps, TNS 0
Setup worst slack, fast corner (BC) 0 ps or more +840.06 ps, TNS 0
Hold worst slack, fast corner (BC)  0 ps or more +17.31 ps, TNS 0
Signal nets routed                  all          279,576 of 279,576
Router DRC violations               0            0
Routed netlist equal to the RTL     proved       proved (exit 0)
Run time, synthesis                              99 s
Run time, layout                                 1,297 s
Run time, equivalence                            353 s
=================================== ============ ============================

The port clock rows are the first and last register clock arrivals of each
corner. The standard cells after layout count every cell but the fill and tap
cells. Layout added 11,068 tie cells, 1,954 clock buffers and 17,617 hold
buffers, and the rest of the growth is buffers and inverters that the repair
steps add for slew, load and setup.
Slack is timed on the parasitics that the router's extraction gives for the
routed design. The worst path of each check is the following.

====== ====== ================================================== ===========
Corner Check  Worst path                                         Slack
====== ====== ================================================== ===========
WC     setup  ``paddr``, through the register decode and the     +265.94 ps
              counter adder, into an event counter of the csr
WC     hold   S2 key register of the lookup, through one         +43.14 ps
              inverter, to its S3 key register
BC     setup  ``req_in_flit``, through the ready logic of        +840.06 ps
              ingress, to ``req_in_ready``
BC     hold   S4 register of the lookup, through one inverter,   +17.31 ps
              to the S5 record
====== ====== ================================================== ===========

The fast-corner setup path counts its output delay from the clock pin of a way
macro, which is the earliest pin of that corner at 200.23 ps.

Two earlier layouts with the same port timing model passed as well, one on
the RTL with a write buffer of 10 records and the earlier APB sampling, and
one with the 16-record buffer and the earlier APB sampling. In the first, the
worst setup path at the slow corner ran from ``paddr`` into the csr event
counters with +348.24 ps.

The flow's stage log gives the following times for the layout above. They add
up to 1,206 s of the 1,297 s of layout.

==================================== ==========
Layout stage                         Time
==================================== ==========
Netlist, floorplan, macros and pins  82 s
Global placement                     179 s
Resizing and detailed placement      61 s
Clock tree and its repair            192 s
Global routing and repair            145 s
Detailed routing                     181 s
Fill, GDS merge and reports          366 s
==================================== ==========

The macro halo is 8 um because at 2 um global routing overfilled the channels
between neighbouring way macros.
