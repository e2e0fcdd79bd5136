SECDED code
===========

Every directory word is stored with a Hsiao single-error-correcting,
double-error-detecting code. The code is built by ``bzd_secded_pkg`` and used
through three combinational modules, so that the syndrome can be formed in the
read stage and the correction applied in the stage after it.

==================  ==========================  ===============================================
Module              Inputs                      Outputs
==================  ==========================  ===============================================
``bzd_secded_enc``  ``data_i``                  ``code_o``
``bzd_secded_syn``  ``code_i``                  ``syndrome_o``
``bzd_secded_fix``  ``code_i``, ``syndrome_i``  ``data_o``, ``single_o`` (corrected),
                                                ``double_o`` (uncorrectable)
==================  ==========================  ===============================================

Widths
------

A word of ``DATA_W`` bits gets ``r + 1`` check bits, where ``r`` is the
smallest number with ``2**r >= DATA_W + r + 1``. The function
``bzd_secded_width(DATA_W)`` gives the codeword width and
``bzd_secded_check_width(DATA_W)`` the number of check bits.

=========  =======  ==========  =====  ===============
Word       Data     Check bits  Code   Check bit range
=========  =======  ==========  =====  ===============
Key        27       7           34     33 to 27
Body       129      9           138    137 to 129
=========  =======  ==========  =====  ===============

Bit layout
----------

Code bit ``i`` below ``DATA_W`` is data bit ``i``. Code bit ``DATA_W + j`` is
check bit ``j``. To flip data bit ``i`` you flip code bit ``i``, and to flip
check bit ``j`` you flip code bit ``DATA_W + j``.

Each data bit has a column of ``r + 1`` bits. The columns are the odd-weight
values of weight 3 and above, taken in order of weight and, within one
weight, in ascending numeric order. Data bit 0 takes the first of them, so the
first columns are 0x07, 0x0B, 0x0D, 0x0E, 0x13 and 0x15 for both word
sizes. Check bit ``j`` is the XOR of every data bit whose column has bit ``j``
set, and its own column is ``1 << j``.

Decoding
--------

The syndrome is the XOR of the stored check bits with the check bits
recomputed from the stored data.

=============================  ===============================  ============  ============
Syndrome                       Meaning                          ``single_o``  ``double_o``
=============================  ===============================  ============  ============
zero                           no error                         0             0
column of data bit ``i``       data bit ``i`` flipped, fixed    1             0
one bit set (``1 << j``)       check bit ``j`` flipped          1             0
any other value                two or more bits flipped         0             1
=============================  ===============================  ============  ============

Note that ``single_o`` is also set for a flipped check bit. The data is then
already correct, but the word must still be written back. Three or more flips
can alias to a single-bit syndrome and be miscorrected, as with any SECDED code.

Write-back
----------

A corrected word is written back whole, key copies and body, with fresh check
bits. The directory array offers one corrected way per lookup for write-back,
chosen in turn, and leaves the other corrected ways of the set to later
lookups. The choice and the way the errors are counted are specified in the
interface specification, section "Uncorrectable errors", and the record that
names the way in section "Error log". A stuck bit is
corrected again on every read, so it is written back each time it is chosen,
and the rotation lets the other corrected ways of its set be chosen in between.

Injecting errors
----------------

Both macro models in ``rtl/sim`` contain the functions
``inject_flip(address, bit_index)``, which inverts one stored bit, and
``peek_bit(address, bit_index)``, which returns one stored bit so that a
testbench can find the way that holds an entry before it injects. A
SystemVerilog testbench calls them by hierarchical name. A C++ harness calls
the DPI exports after ``svSetScope`` on the macro instance.

======================  ==================================================================
Model                   DPI exports
======================  ==================================================================
``fakeram7_256x256``    ``fakeram7_256x256_inject_flip``, ``fakeram7_256x256_peek_bit``
``fakeregfile_128x64``  ``fakeregfile_128x64_inject_flip``, ``fakeregfile_128x64_peek_bit``
======================  ==================================================================

``bzd_ram_sp`` places word ``a`` in macro row ``a / 256`` at macro address
``a % 256``, and bit ``b`` in macro column ``b / 256`` at macro bit
``b % 256``. The instance path is
``gen_macro.gen_row[R].gen_column[C].u_macro``.

``bzd_ram_1r1w`` packs narrow words into one 64-bit macro word. The number of
lanes is the largest of 8, 4, 2 and 1 whose lanes of ``WIDTH`` bits fit in 64
bits. Word ``a`` is in lane ``a % LANES`` of line ``a / LANES``, and lane
``l`` holds bits ``l * WIDTH`` upward. Lines are spread over macro rows of 128
like the words of ``bzd_ram_sp``, and words wider than 64 bits over macro
columns of 64 bits.

Both models start with random contents, so a design must never read a word it
has not written.
