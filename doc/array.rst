Directory array
===============

The directory array (``bzd_dirarray``) holds the 16,384 entries of the slice
in 16 ways of 1,024 sets. A lookup reads one set in all 16 ways at S1 and gets
the corrected, patched entries and the per-way compare results at S3. The
decision that follows writes its new entries at S5 into a per-bank write
buffer, which drains into the macros when the bank is not being read. The
array also holds the pseudo-LRU state, counts the ECC errors that lookups see,
and initializes itself after reset.

======================= ===================================================
Port                    Use
======================= ===================================================
``clk``, ``rst_n``      clock and synchronous active-low reset
``ctl``                 ``bzd_ctl_if.array``: ``init_busy`` out
``arr``                 ``bzd_array_if.array``: read, S3 result, write
                        record, pseudo-LRU update, free write slots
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
``ECC_CORR``     any other nonzero syndrome in any of the three codewords
``ECC_OK``       no error, or the way was replaced by a buffered write
================ ===========================================================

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

Each bank has a buffer of ``WB_DEPTH`` (8) records. A record is a row, a way
mask and one full entry per way. A write record on ``arr.wr_*`` is captured at
the end of its S5 cycle into the buffer of its set's bank. A record with an
empty way mask is ignored. When the bank already holds a record for that row,
the new ways are merged into it and replace the older ones, so a stream of
updates to one set takes a single slot. Otherwise the record takes a new
slot. A bank therefore holds at most one record per row.

Records drain oldest first, one per cycle per bank, and write only the ways in
their mask. Each drain encodes the key once, stores it in both copies, and
encodes the body. A bank never drains in a cycle in which S1 reads it, so a
read always wins. If a record takes a merge in the cycle in which it drains,
its older ways are written and the record stays in the buffer with its merged
ways, to be written again later.

``arr.wb_free[b]`` is the number of free slots in bank ``b`` at the start of
the cycle. A slot freed by a drain shows in the next cycle. You must never
offer a write record to a bank with no free slot, and the issue hold of the
lookup pipeline guarantees this.

Patch
-----

At S3 each way is replaced by the youngest buffered write to it that the
macro read in S1 did not see. Every record captured up to the end of the
lookup's S2 cycle is included. Records captured later reach the lookup
through its own decision bypass. The sources, youngest first, are:

1. the bank's buffered record for the set, as it stands in the S3 cycle;
2. the record of the set that the bank drained in the lookup's S2 cycle.

A record drained in an earlier cycle is already in the macro word that S1
read, and no record can drain in the S1 cycle because the read blocks the
bank. The history therefore holds one record, the one that drained in S2.

To keep S3 short, the buffer matches the S2 row against the slots as they
will stand after that cycle's capture and drain, and registers one select per
slot and way. Replaced ways report ``ECC_OK``.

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
is high. The write buffers are emptied by the reset, and nothing depends on
the initial contents of the macros.

ECC events
----------

For every lookup at S3, the array reports in the next cycle one corrected
event if any way has ``ECC_CORR`` and one uncorrectable event if any way has
``ECC_UE_BODY`` or ``ECC_UE_KEY``. A lookup that sees any of them also sends
one log record, with type ``ELOG_UE_KEY`` if any way lost its key, else
``ELOG_UE_BODY`` if any way lost its body, else ``ELOG_CORRECTED``. The
record carries source 0xFF and address 0, because the array holds no home id
from which to rebuild the block address.

Note that a corrected word stays in the macro until the decision's write-back
is captured, two cycles after the lookup's S3. A lookup of the same set that
issues in either of the next two cycles sees the error again and counts it
again.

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

Flip bits only while the bank's write buffer is empty (``arr.wb_free`` equal
to 8), since a buffered record for the way would overwrite the flip and its
patch would hide it.

Assertions
----------

``bzd_dirarray_chk`` and ``bzd_dirarray_wbuf_chk`` are bound to the array and
to each bank buffer. They check that no write record meets a full bank
buffer, that occupancy stays within the depth and matches the live slots, that
a bank holds one record per row, that no macro is read and written in one
cycle and no bank drains while S1 reads it, that the walk lasts 256 cycles and
nothing is offered during it, that every record captured in a lookup's S1 or
S2 cycle or drained in its S2 cycle replaces its ways at S3, that the
registered patch selects match the buffer at S3, that replaced ways report
``ECC_OK``, and that lost ways never match.
