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
(``build/synth/bzd_top.v``), the reports and ``build/synth/summary.txt``, and
takes about six minutes on 8 cores. It fails when a report is missing or
empty, a macro count differs from the expected 64 and 2, the clock is out of
reach, the estimate shows negative setup slack on any listed path, or any hold
slack is negative. ``make synth-check`` repeats the check on the last reports.

A balanced build spends spare time on area, so the worst paths of the netlist
all end near zero slack whatever their depth. To see how much margin a path
really has, build for speed into a folder of its own::

    make synth SYNTH_GOAL=speed SYNTH_DIR=build/synth/speed

That build aims at the shortest period that the design can reach and lists the
paths that set it.

Results
-------

The figures below were measured by ``make synth`` (balanced) and by the speed
build above on the same RTL.

========= ============== ========= ============== ============
Unit      Module         Cells     Area (um2)     Flip-flops
========= ============== ========= ============== ============
ingress   bzd_ingress       33,595        4,943.6        9,204
dirarray  bzd_dirarray     397,668      235,129.4       87,228
lookup    bzd_lookup        40,099        5,224.7        6,551
tracker   bzd_tracker      115,636       16,450.7       21,067
protocol  bzd_protocol      28,819        4,061.7        6,926
evict     bzd_evict         34,459        4,554.3        5,392
csr       bzd_csr            3,789          527.6          837
total                      654,067      270,892.1      137,205
========= ============== ========= ============== ============

Trackers are credited at S1 and retire from flip-flop state, so no path runs
from acknowledgement screening to the free count or to S1. By the layout
estimate the worst setup path runs from the response port's descriptor lock to
``rsp_out_flit`` (depth 33, +3.2 ps). The S4 loop follows (depth 37,
+15.3 ps), then the tracker active map to the pacer of the evict unit
(depth 35, +41.4 ps). The per-unit path tables and the speed build below are
from an earlier run.

The dirarray area includes the macros, which take 176,671 um2 of the total.
Standard cells take 94,221 um2.

=================================== ============ =====================
Figure                              Value        Make target
=================================== ============ =====================
fakeram7_256x256 macros             64           ``synth``
fakeregfile_128x64 macros           2            ``synth``
Setup slack, layout estimate        +3.2 ps      ``synth``
Worst hold slack, fast corner       +13.3 ps     ``synth``
Shortest period, speed build        1,610 ps     ``synth`` (speed)
Setup margin at 2,780 ps, speed     1,170 ps     ``synth`` (speed)
=================================== ============ =====================

No path fails at 2.78 ns. Built for speed, the design reaches 1.61 ns by the
layout estimate, so every path has more than 1 ns of real margin at the slow
corner before layout.

Worst paths
-----------

The table lists the worst path into each unit by ideal clocks in the balanced
netlist, and the slack of the unit's worst path in the speed build. Depth
counts the logic cells between the launching and the capturing register. A
path into a unit can start in another.

========= ================================================ ====== ========= =========
Unit      Worst path, balanced netlist                     Depth  Balanced  Speed
========= ================================================ ====== ========= =========
ingress   response event queue, through acknowledgement    37     +188 ps   +1000 ps
          screening in the tracker, to the write queue
dirarray  retry-queue state in the tracker, through the    36     +341 ps   +764 ps
          lookup's write record, to the write-buffer
          history
lookup    S5 record, through the bypass, the decision      37     +205 ps   +1044 ps
          table and the victim choice, back to the S5
          record (the S4 loop)
tracker   tracker state, through the follow-up requests,   49     -331 ps   +968 ps
          to the LLC follow-up arbiter
protocol  tracker active map, through the free-tracker     50     -60 ps    +1071 ps
          search and the S5 snoop message, to the snoop
          queue
evict     tracker active map, through the free-tracker     41     -308 ps   +1078 ps
          search and the eviction record, to the pacer's
          pending-block map
csr       ``paddr``, through the write decode and the      38     -283 ps   +626 ps
          error-count adder, to the error count
outputs   ingress Error queue, through the response port,  27     +274 ps   +937 ps
          to ``rsp_out_flit``
========= ================================================ ====== ========= =========

The negative balanced figures are not misses. These paths are built as long
chains to save area, because the layout estimate gives them time, and the
ideal-clock timer loads their wide nets without the buffers that layout adds.
The same units have 0.6 ns to 1.1 ns of margin in the speed build.

The layout estimate lists the latest paths of each kind. In the balanced
netlist these are the following.

=============================================== ======================= ====== =========
Start                                           End                     Depth  Slack
=============================================== ======================= ====== =========
lookup S5 ``decided``                           lookup S5 ``touch``     37     +2.8 ps
protocol response port lock                     ``rsp_out_flit``        31     +4.2 ps
protocol snoop queue count                      ``snp_out_flit``        28     +9.0 ps
lookup S5 ``decided``                           lookup S5 ``touch_way`` 36     +13.6 ps
dirarray write-buffer head (bank 2)             way macro write data    15     +19.9 ps
``rst_n``                                       ``pready``              3      +21.7 ps
``rst_n``                                       ``rsp_out_flit``        7      +63.3 ps
``paddr``                                       csr error count         38     +372.2 ps
=============================================== ======================= ====== =========

In the speed build the snoop output sets the period (0 ps at 1,610 ps, from the
snoop port's descriptor lock or from the paced BackInv offer of the evict unit
to ``snp_out_flit``), followed by the S4 loop (+78 ps), the csr event counters
from ``paddr`` (+171 ps) and the ready outputs from the reset (+263 ps and
more).

The worst hold path runs from a write-buffer slot through two cells to the
write data of a way macro, whose hold time is 50 ps. It meets by 13.3 ps with
ideal clocks. Layout must balance the clock to the macros against the
write-buffer registers, and the hold repair of layout covers what remains.

Paths for RTL work
------------------

No path fails at synthesis. The paths below are the ones within 100 ps of the
clock in the balanced netlist by the layout estimate, the ones that set the
period of the speed build, and the ones that are negative by ideal clocks.
Most cross a unit boundary, drive a port combinationally or fan out to macros
across the die, which is where layout adds the most wire on a die of about
710 um. Each fix keeps the stated latency unless the entry says otherwise.

#. S4 decision loop (lookup, protocol, evict). From the S5 record of the
   previous decision (``decided``, victim and lock ways) through the S4 bypass
   and patched compare, the classification, the decision table in
   ``bzd_proto_decide``, the tracker shortage test, the victim choice in
   ``bzd_evict``, the new-way choice and the pseudo-LRU touch encoder, back to
   the S5 record. Balanced +2.8 ps at depth 37, speed +78 ps at 1,610 ps. The
   loop runs from lookup (13 cells) into protocol (11), back into lookup, into
   evict and back into lookup (10). Fixes:

   * Evaluate the decision table in parallel on the S3 entries and on the
     entries that the two previous decisions wrote, for each of the four
     classifications (block hit, region hit, same-owner extension, miss).
     Both sets of entries are in registers at the start of S4, so the patch
     and the patched classification then only select one result, one-hot,
     instead of feeding the table.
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
   test, to ``snp_out_flit``. Balanced +9.0 ps at depth 28, and it sets the
   period of the speed build. The output delay leaves 75% of the cycle for
   this path. To fix it, keep the next target of the granted descriptor registered
   (one-hot and encoded), updated at each send from the remaining targets,
   and register the port outputs. An output register adds one cycle to the
   first snoop flit, which the spare cycle of the 8-cycle budget covers.

#. Response output port (protocol). From the port's descriptor lock and the
   ingress Error queue, through the round-robin choice among decisions,
   follow-ups and Errors, to ``rsp_out_flit``. Balanced +4.2 ps at depth 31.
   As for the snoop port, arbitrate from registered non-empty flags and
   register the port outputs.

#. Write-buffer drain to the way macros (dirarray). From the head pointer of a
   bank's write buffer through the slot select to the write data of the 16
   macros of that bank. Balanced +19.9 ps at depth 15. By ideal clocks the
   path has 1,070 ps, so the estimate's time goes into the wires from one
   buffer to macros spread over the die. To fix it, keep the head pointer one-hot,
   and register the selected record once per group of ways beside their
   macros. The macro then writes one cycle after the record leaves the
   buffer, so the write-buffer history must hold the record for one cycle
   more.

#. Free-tracker search into the S5 payloads (tracker, lookup, evict,
   protocol). From the tracker active map through the search for the first two
   free trackers (``alloc_tid``), the eviction record of the lookup and the
   snoop message, to the pacer's pending-block map (decoded by tracker id) and
   to the snoop queue. Balanced -308 ps and -60 ps by ideal clocks at depths 41
   and 50. To fix it, register the next two free tracker ids one cycle ahead, and
   remove the ids that an allocation takes in the same cycle with a one-hot
   mask, so S5 reads registers.

#. Tracker follow-up and retire arbiters (tracker). From tracker state through
   the follow-up and retire request vectors into the 64-way round-robin
   arbiters, whose grant feeds a 64-bit subtraction for the next mask.
   Balanced -331 ps by ideal clocks at depth 49. To fix it, register the request
   vectors, and build the 64-way arbiter in ``bzd_arb_rr`` as eight groups of
   eight with a one-hot group select and a prefix-OR mask update. The change
   to ``bzd_arb_rr`` also shortens the 64-way arbiter of the BackInv pacer. A
   registered request vector delays retirement by one cycle, which the tracker
   occupancy budget must absorb.

#. APB writes into the counters and error log (csr). From ``paddr`` through the
   register decode, the clear select in front of the 32-bit add, the add of
   the arrivals and the saturation, to the error count and the event
   counters. Balanced -283 ps by ideal clocks at depth 38, estimate +372 ps,
   speed +171 ps at 1,610 ps. To fix it, compute the sum from the register alone and
   apply the clear in the final select (the arrivals when cleared, else the
   saturated sum), and decode ``paddr`` in the APB setup phase into a
   registered one-hot select for the access phase.

#. Ready outputs from the inputs (ingress). ``req_in_ready`` and
   ``rsp_in_ready`` depend on the head marker and the opcode of the flit on
   offer, because a PutM or data head needs a free block buffer. These paths
   run from an input to an output, so they get only the half of the cycle
   that the two port delays leave, and the sender sees them in its own timing
   as well. To fix it, drive each ready from registered state alone, for example by
   accepting a head only while a block buffer is free, whatever its opcode.

The reset to ``pready`` and the other ready outputs (3 to 7 cells) also runs
from an input to an output. It is kept combinational on purpose, since no port
may accept a transfer in the first cycle of reset. Its +21.7 ps in the balanced
netlist comes from area recovery on three cells, and the speed build gives it
more than 260 ps.

The SECDED trees of the directory array, the tracker and retry-queue search,
and acknowledgement screening from ``rsp_in`` to the ack accept need no work.
The worst of them, acknowledgement screening, has 1 ns of margin in the speed
build.

Layout configuration
--------------------

``syn/config.mk`` sets up the stock OpenROAD flow for the netlist of
``make synth``. It lists the two macros in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``, times setup at the slow corner and hold at the fast one
(``CORNERS = WC BC``), keeps a 2 um halo round each macro, and lets the macro
cells stay empty in the GDS. A floorplan trial of the full design placed the
66 macros in a die of 709 um by 709 um (55% utilization, 300,785 um2 of rows
for 94,538 um2 of cells) and built the power grid in under three minutes.
Placement and routing of the full design were not run.
