Register block
==============

The register block (``bzd_csr``) is the APB4 completer of the slice. It holds
the BackInv pacing interval and the interrupt enables, drives the mode to the
other units, adds the event counts of the six units into the counters, and
keeps the error log. The registers and their fields are listed in the
interface specification, section "Registers".

APB access
----------

Every access completes without wait states. The block samples the read data
and the response in the setup phase and returns them in the access phase, so
a read returns the register as it was at the end of the setup phase. A write
takes effect at the end of its access phase. Byte strobes (``pstrb``) and
protection (``pprot``) are ignored, and every write writes the whole register.
A write to a read-only register has no effect and completes without an error.

Mode writes
-----------

The drain, flush and commit sequence is not built yet, so the slice always
runs in the reset mode (region size 8, plain mapping, lazy merge on). A MODE
write is not applied, and MODE keeps reading the active mode. A write to
CONTROL has no effect, and STATUS never shows a drain or a flushed slice.

A MODE write is refused with PSLVERR while the reset walk runs (STATUS bit 0)
or when its region size field is above 4, which would be more than 16 blocks.
A refused write counts in CNT_REFUSED and writes the error log with type 13,
source 0 and address 0.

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
refused mode writes. Records are registered on arrival and logged one cycle
later. The log keeps the first record after it was cleared. When several
records arrive in one cycle and the log is empty, the first of them in this
order is kept: ingress, array, lookup, tracker, protocol, evict, register
block. Every record counts in ERR_COUNT, including the one that is kept, and
ERR_COUNT saturates at 0xFFFFFFFF. The overflow bit is set as soon as the log
has counted more than one record.

Writing 1 to ERR_INFO bit 0 clears the valid and overflow bits, the type,
source and address, and ERR_COUNT. A record that is logged in the cycle of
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
