Directory array
===============

The directory array (``bzd_dirarray``) holds the 16,384 entries of the slice
in 16 ways of 1,024 sets. A lookup reads one set in all 16 ways at S1 and gets
the corrected, patched entries and the per-way compare results at S3. The
decision that follows writes its new entries at S5 into a write buffer shared
by the four banks, which drains into the macros of a bank whenever S1 is not
reading it. The
array also holds the pseudo-LRU state, counts the ECC errors that lookups see,
and initializes itself after reset.

======================= ===================================================
Port                    Use
======================= ===================================================
``clk``, ``rst_n``      clock and synchronous active-low reset
``ctl``                 ``bzd_ctl_if.array``: ``init_busy`` out
``arr``                 ``bzd_array_if.array``: read, S3 result, write
                        record, pseudo-LRU update, free write records,
                        entry of the ECC log record
``ev``                  ``bzd_event_if.source``: ECC counts and log records
======================= ===================================================

Storage layout
--------------

Each way is four banks of 256 rows, and each bank is one ``bzd_ram_sp`` of 256
words of 206 bits. The wrapper maps it to one ``fakeram7_256x256`` macro and
writes zeros above bit 205, so the array uses 64 macros. Set ``s`` is held in bank ``bzd_bank(s)`` at row ``bzd_row(s)``:

* the bank is the XOR of the five bit pairs of the set index
  (``s[1:0] ^ s[3:2] ^ s[5:4] ^ s[7:6] ^ s[9:8]``);
* the row is ``s[9:2]``.

The fold spreads power-of-two set strides over the banks. Given a bank and a
row, the set is ``{row, bank ^ row[1:0] ^ row[3:2] ^ row[5:4] ^ row[7:6]}``.

A macro word holds one entry as three SECDED codewords. The key (valid,
format and tag) is stored twice, so that a double error in one copy does not
lose the address. Each codeword has its data in its low bits and its check
bits above them, as described in the document "SECDED code", section "Bit
layout".

============ ======================================================
Word bits    Contents
============ ======================================================
24:0         key copy A, tag
25           key copy A, format (1 region)
26           key copy A, valid
33:27        key copy A, check bits 6:0
58:34        key copy B, tag
59           key copy B, format
60           key copy B, valid
67:61        key copy B, check bits 6:0
195:68       body ``vec[127:0]``
196          body ``state`` (block entries, 1 for EM)
205:197      body check bits 8:0
255:206      zero, never checked
============ ======================================================

In a block entry, body bit ``68 + c`` is the sharer bit of core ``c``. In a
region entry, bits 74:68 are the owner and bit ``75 + i`` is the presence bit
of block ``i`` of the region (its region block index), and bits 196:91 are
zero. Only the low 2^k presence bits are used at a region size of 2^k blocks.

Lookup
------

In S1 the array enables the 16 macros of the set's bank for a read. In S2 it
selects that bank's macro outputs, forms the syndromes of both key copies and
the body, and registers the codewords with their syndromes. In S3 it corrects
every codeword, replaces each way that a buffered write covers, and compares.
The S3 outputs are combinational from registers of the array, so they are
valid early in the S3 cycle.

Each way gets one of four ECC results. Key copy A is used unless it is
uncorrectable, in which case copy B is used.

================ ===========================================================
``s3_ecc``       Condition
================ ===========================================================
``ECC_UE_KEY``   both key copies uncorrectable
``ECC_UE_BODY``  body uncorrectable and the key says the entry is valid
``ECC_CORR``     any other nonzero syndrome in any of the three codewords,
                 in the way chosen for write-back
``ECC_OK``       no error, the way was replaced by a buffered write, or a
                 corrected way other than the chosen one
================ ===========================================================

Only one corrected way per lookup is reported as ``ECC_CORR``, because the
lookup writes back every way so marked and a write record has room for only
one corrected way beside the ways that the decision changes. A corrected way
reported as ``ECC_OK`` still carries its corrected entry, and a later lookup of
the set writes it back.

The choice rotates, so that a hard fault in one way cannot keep the other
corrected ways of its set from being written back. The array holds a 4-bit
scrub start, which is 0 after reset. A lookup chooses the first corrected way
at or above the start, wrapping past way 15, and every lookup that reports a
corrected way sets the start to the way after the chosen one. A set with ``n``
corrected ways therefore has every one of them chosen within ``n`` lookups of
the set that report a correction, as long as no lookup of another set reports
one in between. The start is shared by all sets, so corrections in other sets
can move it between two lookups of a set, and the bound then does not hold.

A lost body in an invalid entry holds nothing, so it counts as corrected, and
the write-back clears it. For ``ECC_UE_BODY`` the key of ``s3_entry`` is
correct and the body is undefined. For ``ECC_UE_KEY`` the whole entry is
undefined.

The compare results for way ``w`` use the entry after correction and patch.
A way takes part only when its key is valid and its result is ``ECC_OK`` or
``ECC_CORR``, so an invalid or uncorrectable way never matches.

================= =====================================================================
Output            Condition
================= =====================================================================
``s3_blk_hit``    block format and tag equal to ``rd_tag``
``s3_reg_match``  region format and tag equal to ``rd_tag`` above the low ``rd_rlog`` bits
``s3_reg_bit``    ``s3_reg_match`` and presence bit ``rd_rbi`` set
``s3_reg_own``    ``s3_reg_match`` and owner equal to ``rd_requester``
================= =====================================================================

The array never writes a corrected entry back by itself. The lookup does that
through its own write record.

Write buffer
------------

The write buffer holds ``WB_DEPTH`` (16) write records for all four banks. A
record names a bank and a row and has ``WB_LANES`` (4) lanes, each holding one
way number and the full entry for that way. A write record on ``arr.wr_*`` is
captured at the end of its S5 cycle into the lowest free slot, with its ways
packed into lanes from the lowest way up. A record with an empty way mask is
ignored. A decision changes at most three ways (the hit way, the new or
extended way and the fold target), and at most one corrected way is added for
write-back, so four lanes are enough. A lookup that finds an uncorrectable way
will write only that way once recovery is built (see the lookup pipeline notes,
section "Limits"), so recovery needs no fifth lane.

When a captured way is already buffered for the same set, the older lane is
dropped in the same cycle, so the new record holds the only copy. A set and
way are therefore held by at most one lane, and a stream of updates to one
entry keeps a single record in the buffer. A slot whose lanes have all been
dropped or drained is free.

Each bank drains its oldest record in every cycle in which S1 does not read
that bank, so up to four records drain in one cycle. A drain writes every live
lane of the record into the macro of its way in that bank. Each drain encodes
the key once, stores it in both copies, and encodes the body. The oldest
record of each bank is chosen one cycle ahead and registered, because the read
that blocks a drain is known only late in the cycle.

``arr.wb_free[b]`` is the number of further write records that the buffer can
accept, which is its number of free slots at the start of the cycle. Every bank
reports the same count, because the slots are shared. A slot freed by a drain
shows in the next cycle. You must never offer a write record when the count is
zero, and the issue hold of the lookup pipeline guarantees this, because it
reserves one slot for every lookup in flight and one for the lookup it issues.

The depth follows from that hold. At one lookup per cycle the hold needs five
free slots, so request in is held once more than 11 records are buffered. A
record stays for at least one cycle after its capture, and longer while S1
reads its bank or older records of its bank drain first. Records accumulate
in a bank only while it receives more lookups than it has cycles without a
read, and the records of every bank count against the same slots. The interface
specification, section "Performance", states the resulting hold as the
backlogs of the banks, and the rate of traffic that keeps more than half of
its lookups in one bank.

Consecutive lookups in one bank fill the buffer, because the bank cannot drain
while they read it. Each record is captured four cycles after its read, so in
the cycle after a run of ``n`` such lookups (``n`` of 5 or more), ``n - 4``
records of the bank are waiting and four more lookups of the bank are in
flight. The count stays there for five cycles, while the last four records of
the run are captured and the bank drains one per cycle. With no other records
waiting, the lookup that follows the run therefore needs ``n + 1`` of the 16
slots. Lookups of a bank between lookups of other banks also stop its drain,
so a mixed stream can reach the same count with shorter runs.

A stream whose sets all fall in one bank drains only in the cycles between its
reads, and once it has filled the buffer this sets its rate, whatever the
depth. Each issue then has two lookups in flight and needs three free slots.
The one in S5 is captured in the issue cycle while the read stops the drain,
so the stream brings the buffer down to two free slots. In the lookup
testbench (``make test-lookup_unit``) a stream of 48 such lookups runs at 0.60
lookups per cycle, because the first 16 issue back to back into the empty
buffer.

Note that at least two slots are always free, so the buffer never holds more
than 14 records. Free slots fall only by captures, one per cycle, so going from
two to one needs a capture in a cycle in which nothing drains. S1 must then
read the bank of every buffered record, and with two free slots the hold
allows that read only while the capturing lookup is the only one in S2 to S5.
The three cycles before it therefore issued nothing, and the bank drained a
record in each of them, because at least 11 of the 14 records were already
buffered. At the start of those cycles the free slots covered every lookup in
S2 to S5, the capturing one included, so with the three drains at least four
slots would be free at the read. The two slots are still part of the count
that the hold compares, so they set how early a lookup may issue.

Patch
-----

At S3 each way is replaced by the youngest buffered write to it that the
macro read in S1 did not see. In the lookup's S2 cycle the buffer matches the
set against every live lane as it will stand after that cycle's capture, and
registers one select per lane, so S3 only selects. Every record captured up to
the end of the S2 cycle is included. Records captured later reach the lookup
through its own decision bypass.

A lane that drains in the lookup's S2 cycle is still selected, because the
macro took it after the S1 read, unless a record captured at the end of that
cycle writes the same way. The capture takes priority and the draining lane is
dropped from the select, so the lookup reads the newer entry and each way
comes from one lane at most. Its slot counts as free only from the next
cycle, so no capture can overwrite the lane before the lookup reads it at S3.
This is the drain history, and it takes no slot of its own. A record drained
in an earlier cycle is already in the macro word that S1 read, and no record of
the bank can drain in the S1 cycle because the read blocks it. Replaced ways
report ``ECC_OK``.

Pseudo-LRU state
----------------

The 15 pseudo-LRU bits of the 1,024 sets sit in two ``bzd_ram_1r1w`` of 128
words of 64 bits, four sets per word. Set ``s`` is in register file ``s[9]``,
word ``s[8:2]``, bits ``15 * s[1:0]`` upward, and a write uses the write mask
to leave the other three sets alone. The bits are read at S1 and appear on
``s3_plru``, and ``plru_wr_*`` writes them at the end of its cycle. A read in
the cycle of a write to the same set returns the old bits, and the array adds
no bypass.

Reset walk
----------

From the first cycle after reset the array writes every row of every bank and
way with an invalid entry (all zero, which is a valid codeword), all 64
macros in parallel, and clears the pseudo-LRU words in the first 128 of those
cycles. The walk takes 256 cycles. ``ctl.init_busy`` is high during reset and
the walk. No lookup, write record or pseudo-LRU write may be offered while it
is high. The write buffer is emptied by the reset, and nothing depends on
the initial contents of the macros.

ECC events
----------

For every lookup at S3, the array reports in the next cycle one corrected
event if any way has ``ECC_CORR`` and one uncorrectable event if any way has
``ECC_UE_BODY`` or ``ECC_UE_KEY``. A lookup that sees any of them also sends
one log record, with type ``ELOG_UE_KEY`` if any way lost its key, else
``ELOG_UE_BODY`` if any way lost its body, else ``ELOG_CORRECTED``. The record
names the lowest way of its type, or for a correction the way offered for
write-back, and carries source 0 and the region flag of that way. The array
registers the corrected key of that way with the record and hands it to the
lookup on ``arr.log_key_lost``, ``arr.log_region`` and ``arr.log_tag``. The
lookup, which holds the home id and the set, returns the address field on
``arr.log_addr`` in the same cycle: the set index for a lost key, else the
address rebuilt from the key as for a victim. The layout is given in the
interface specification, section "Error log".

The rules by which these events are counted, and by which a corrected way is
written back, are given in the interface specification, section
"Uncorrectable errors".

Error injection
---------------

Both macro models contain ``inject_flip(address, bit_index)``, described in
the document "SECDED code", section "Injecting errors". For way ``w`` of set
``s``, the word is in the instance below (from ``bzd_top``), at address
``bzd_row(s)``, with the bits of the table in "Storage layout".

.. code-block:: text

   u_dirarray.gen_way[w].u_way.gen_bank[bzd_bank(s)].u_ram.gen_macro.gen_row[0].gen_column[0].u_macro

The pseudo-LRU bits of set ``s`` are bits ``15 * s[1:0]`` to
``15 * s[1:0] + 14`` at address ``s[8:2]`` of
``u_dirarray.u_plru.gen_rf[s[9]].u_rf.gen_macro.gen_row[0].gen_column[0].u_macro``.
They carry no ECC.

Flip bits only while the write buffer is empty (``arr.wb_free`` equal to
``WB_DEPTH``, 16), since a buffered record for the way would overwrite the flip
and its patch would hide it.

Assertions
----------

``bzd_dirarray_chk`` and ``bzd_dirarray_wbuf_chk`` are bound to the array and
to its write buffer. They check that every capture finds a free slot and fits
the lanes of one record, that two slots always stay free, that the free count matches the live slots, that a set
and way are held by at most one lane, that each bank drains its oldest record,
that no macro is read and written in one cycle and no bank drains while S1
reads it, that the walk lasts 256 cycles and nothing is offered during it, and
that at most one way per lookup is reported as ``ECC_CORR``, and that the probe
never selects a lane that a capture of the same cycle replaces. For the patch,
the array checker keeps its own copy of the youngest entry written to every
way of every set. At S3 every way that reads without error, or with a
corrected error in a valid entry, must equal that copy as it stood at the end
of the lookup's S2 cycle. It also checks that every record captured in a
lookup's S1 or S2 cycle or drained in its S2 cycle replaces its ways, that
replaced ways report ``ECC_OK``, and that lost ways never match.
