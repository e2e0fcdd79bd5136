Register block
==============

The register block (``bzd_csr``) is the APB4 completer of the slice. It holds
the BackInv pacing interval and the interrupt enables, runs the mode change
and drives the applied mode to the other units, adds the event counts of the six units into the counters, and
keeps the error log. The registers and their fields are listed in the
interface specification, section "Registers".

APB access
----------

Every access completes without wait states. The block samples the read data
and the response in every cycle in which no access completes and returns them
in the access phase, so a read returns the register as it was at the end of
the setup phase. A write takes effect at the end of its access phase. The
three sampling registers have no reset. In reset they take the value that
each register reads in the first cycle after reset, and a MODE write is
refused there because ``init_busy`` is high in reset. A transfer whose setup
phase falls in reset, or whose access phase waits through it, therefore
completes in the first cycle after reset as one that started then. The
register block must supply those reset values itself, since after a one-cycle
reset the registers still hold their old values in the reset cycle. Byte strobes (``pstrb``) and
protection (``pprot``) are ignored, and every write writes the whole register.
A write to a read-only register has no effect and completes without an error.

Mode changes
------------

``bzd_csr_mode`` runs the mode change. It holds two copies of the mode: the
pending mode, which MODE reads, and the applied mode, which drives
``ctl.rlog``, ``ctl.hash`` and ``ctl.lazy`` to every unit. Both reset to
region size 8, plain mapping and lazy merge on. An accepted MODE write loads
the pending mode and starts the sequence, and the commit copies it into the
applied mode.

============== ============================================= ===================
State          Leaves when                                   STATUS
============== ============================================= ===================
run            a MODE write is accepted                      bits 1 and 2 clear
drain          request in holds no request, no lookup is in  bit 1
               S2 to S5, every tracker is free and the
               retry queue is empty (the walk starts)
walk           the flush walk reports done                   bit 1
flush          the LLC port sends the Flush                  bit 1
flush wait     FlushDone arrives                             bit 1
flushed        CONTROL bit 0 is written as 1                 bit 2
============== ============================================= ===================

``ctl.req_stop`` is high in every state but run, and the ingress takes no new
header flit while it is high. The drain knows that the ingress holds no
request from ``drain.req_empty``, which is high when the request queue toward
the pipeline is empty and no request buffer is in use. That also covers a PutM
whose data flits are still arriving. ``ctl.pipe_empty`` comes from the lookup
and ``ctl.idle`` from the tracker unit.

In the flush state the block raises ``drain.flush_req`` while the walk is done,
every tracker is free, the retry queue, the pipeline and every data buffer are
empty and no Write waits for its WriteDone. The LLC port offers the Flush only
when it has no other command to send, and then holds it until the LLC bank
takes it. The walk itself is part of ``bzd_evict`` and is described in the
eviction notes.

A MODE write is refused with PSLVERR while the reset walk runs (STATUS bit 0),
in every state but run, or when its region size field is above 4, which would
be more than 16 blocks. A refused write counts in CNT_REFUSED and writes the
error log with type 13, source 0 and address 0. A CONTROL write outside the
flushed state is ignored without an error.

Event counters
--------------

Every unit reports, in each cycle, a count from 0 to 3 for each event class.
The block adds the counts of the six units in one cycle and accumulates the
sum in the next, so an event is visible in its counter from the second cycle
after the unit reports it. Refused mode writes are counted by the block
itself. A write to a counter clears it, and a sum that reaches the counter in
the cycle of the write is added after the clear.

Error log
---------

Each unit can send one log record per cycle, and the block adds its own for
refused mode writes. The array sends the ECC records, with the address that
the lookup rebuilds in the same cycle, and every other unit sends way 0 and
region flag 0. Beside a lost key record, the array flags a second error when
the lookup also read a lost body, and the block logs it as a lost body record
with way 0 and address 0 that arrives with the array's own. Records are
registered on arrival and logged one cycle later. The log keeps the first
record after it was cleared. When several records arrive in one cycle and the
log is empty, the first of them in this order is kept: ingress, array, lookup,
tracker, protocol, evict, register block, the array's second error. The
second error is never kept, because the array's own record always comes
with it. Every record counts in ERR_COUNT, including the one that is kept, and
ERR_COUNT saturates at 0xFFFFFFFF. The overflow bit is set as soon as the log
has counted more than one record.

Writing 1 to ERR_INFO bit 0 clears the valid and overflow bits, the type,
source, way, region flag and address, and ERR_COUNT. A record that is logged in the cycle of
the clearing write becomes the first record after the clear.

Interrupt
---------

A logged record sets the IRQ_STATUS bit of its class, whether or not it is
the one the log keeps.

=====  ================  ==========
Bit    Class             Log types
=====  ================  ==========
0      rejected          1 to 6
1      stale             7 to 9
2      corrected         10
3      uncorrectable     11, 12
4      refused           13
=====  ================  ==========

A set bit stays set until you write 1 to it. When a record sets a bit in the
same cycle as the write clears it, the bit stays set. ``irq`` is registered.
It is high one cycle after any IRQ_STATUS bit is set together with its IRQ_EN
bit, and it is low in reset.

Mode change checker
-------------------

``bzd_csr_mode_chk`` is bound to ``bzd_csr`` and asserts the following.

==================== ==========================================================
Assertion group      Property
==================== ==========================================================
sequence             exactly one of run, mode change and flushed at a time,
                     request in stopped in every state but run, and no header
                     flit accepted while it is stopped
start                a MODE write starts a sequence only in run after the reset
                     walk, and the walk starts only on a drained slice
Flush                sent once per sequence, and only when the walk is done,
                     every tracker is free and the retry queue, the pipeline,
                     the request path and every data buffer are empty and
                     every Write has its WriteDone
flushed              entered only on FlushDone, and the slice stays empty
commit               a commit while flushed applies the pending mode and
                     reopens request in, a commit at any other time changes
                     nothing, and the applied mode changes at no other time
==================== ==========================================================
