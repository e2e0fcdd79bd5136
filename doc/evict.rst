Eviction
========

``bzd_evict`` serves three stages of the lookup, sends the BackInvs of region
victims and recoveries and runs the flush walk of a mode change. Its S3, S4 and S5 logic is
combinational. The pacer and the walk are the only state in the unit.

Fold candidates (S3)
--------------------

For every way that holds a valid block entry in EM, the unit looks for a valid
region entry in the same set whose owner is the block's owner and whose tag
bits above the region size match the block's. ``pre_fold_ok`` marks such ways
and ``pre_fold_way`` names the lowest matching region way. Both are zero when
lazy merge is off or the region size is 1.

The ways are judged as read, before S4 learns which of them failed their
check. A way with an uncorrectable word (``pre_ue``) can be marked on its raw
contents, and S4 clears its mark and locks it as a target, so it is never
folded or folded into.

Way choice (S4)
---------------

When the decision needs a new entry (``ch_need``), the first invalid way wins
and nothing is evicted. With every way valid, the victim is the pseudo-LRU way
among the ways that are neither locked nor touched by the decision. The tree
has 15 nodes, node ``n`` has children ``2n+1`` and ``2n+2``, and a node bit of
0 points left. At each node the walk follows the bit unless that side holds no
eligible way, in which case it takes the other side.

=================== ============================================================
Output              Meaning
=================== ============================================================
``ch_found``        a way was found (invalid, or an eligible victim)
``ch_way``          that way
``ch_evict``        the way is valid, so its entry is evicted
``ch_fold``         the victim folds into ``ch_fold_way_out``
=================== ============================================================

The victim folds when its ``ch_fold_ok`` bit is set and its target way is
neither locked nor touched. Otherwise it is evicted. Each way's fold
permission is computed beside the tree walk and the victim only selects it, to
keep the S4 loop short.

Eviction build (S5)
-------------------

The lookup passes the victim's address (``bl_addr``), which is the block, or
the first block of a region under the current mode. The unit drives the
eviction tracker and the S5 snoop from it.

================ ================== ================================ ==================
Victim           Tracker kind       Awaited                          Snoop at S5
================ ================== ================================ ==================
block in S       block eviction     one InvAck per sharer            Inv to every
                                                                     sharer
block in EM      block eviction     one InvAck from the owner        BackInv to the
                                                                     owner, the
                                                                     block's bit in
                                                                     the mask
region           region eviction,   one InvAck per present block,    none, the pacer
                 whole region       from the owner                   sends them
                 locked
================ ================== ================================ ==================

A region tracker's address is the region's first block, and its pending blocks
are the presence bits placed at the region's offset in its 16-block group.

When ``bl_recover`` is high, the lookup passes the way with an uncorrectable
body as it was read. Its key (valid, format and tag) is good, so the address
can be rebuilt, and its body is ignored. The unit then builds a recovery
tracker for the first allocation slot instead of an eviction.

The lookup also passes the finished recovery mask (``bl_recover_mask``),
placed in the 16-block group. For a block entry it is the block's bit. For a
region entry it is the region's blocks without those that other entries of
the set track. The lookup builds it at S5 from the set as the recovering
lookup saw it: every other valid way of the region without an uncorrectable
word takes out its block (a block entry) or its presence bits (a region
entry). The unit uses the mask as it is.

================= ==============================================================
Recovery field    Value
================= ==============================================================
kind              TRK_RECOVER
addr              the block, or the first block of the region under the applied
                  region size
region_lock       1 for a region entry, 0 for a block entry
rlog, set         the applied region size and the lookup's set
way_mask          0, since the way is invalidated in the same decision
requester, txn    0
follow            none, and no CompAck is expected
pending_cores     all 128 cores
pending_blocks    the recovery mask (``bl_recover_mask``)
count             128
================= ==============================================================

A recovery sends no snoop at S5. Its BackInvs leave through the pacer. Every
snoop of an eviction has ``dir_inv`` set. The unit counts no events itself,
because the snoop port counts the invalidations as it sends them.

BackInv pacer
-------------

When ``bl_commit`` is high for a region victim, the pacer stores its tracker
id, generation, owner, first block and pending blocks in the entry of that
tracker. Each cycle it picks one entry round-robin among those whose interval
has run out and that still have blocks to send, and offers a BackInv to the
owner for the lowest remaining block, with that one bit in the mask and the
region's first block as the address. One offer is held in a register until the
snoop port takes it.

With the port free, the first BackInv of a victim is on snoop out two cycles
after the commit, and the next ones follow every N cycles, where N is the PACE
register (0 acts as 1). Several victims share the pacer, and each keeps its own
interval. A stall at the port delays a victim's next BackInv but never brings
two closer than N cycles. Reset clears every entry.

A recovery is captured in the same way when ``bl_commit`` and ``bl_recover`` are
both high. Its entry keeps the tracker's address and generation, the recovery
mask and the next core, which starts at
0. The entry is eligible in every cycle in which the tracker unit's hold for
that tracker (``rcv.hold``) is clear and its delay has run out. The delay
counts two ends of a free-running epoch of 512 cycles from the commit, so it
lasts 513 to 1,024 cycles. It keeps every recovery BackInv at least 512 cycles
behind the recovery's decision, which is the time that the specification gives
a PutAck to reach its core. Each time it is picked it offers one
BackInv to its next core, with the whole mask and ``dir_inv`` set, and moves to
the following core. After core 127 the entry is empty. A recovery is not paced
by the PACE register and stays eligible while its previous BackInv is on offer,
so with the port free and no other entry eligible its 128 BackInvs leave on
128 consecutive cycles. With no older lock on its blocks, the first is on
snoop out two cycles after the delay has run out. The round-robin pick shares the port
between recoveries and paced region victims. The hold is set from the cycle
after the commit, so the pacer never offers a recovery's BackInv before the
tracker unit has compared its lock with the older trackers.

The owner's answer for a block counts only once that block's BackInv has left
on snoop out. The snoop port reports each BackInv to the trackers, which keep
a mask of sent blocks per region victim (see the tracker document).

Flush walk
----------

``bzd_evict_flush`` offers one flush step per cycle to the issue stage, where
it comes after retried lookups and new requests. A step names one set. It
starts when the register block pulses ``ctl.walk_start`` while request in is
stopped, and it is taken only while the walk runs.

The lookup decides each step at S4 (see the pipeline notes) and reports one of
three outcomes to the walk a cycle later.

============ ========================================= =========================
Outcome      Meaning                                   Walk
============ ========================================= =========================
evicted      the lowest valid, unlocked way of the     walks the set again
             set was evicted
empty        the set holds no valid way                moves on
retry        valid ways are left, but all are locked,  walks the set again
             or no tracker is free
============ ========================================= =========================

The walk does not wait for a report before it offers the next set. A cursor
moves up by one set per step taken, and a report of evicted or retry for a set
below the cursor moves the cursor back to that set. Steps already in flight
behind it repeat work that the new pass does again, which costs nothing but
cycles. An empty directory is therefore walked at one set per cycle. The walk
is done when the cursor has passed set 1,023 and every step has reported.
Because nothing enters the directory while request in is stopped, a set that
reported empty stays empty, and the last step of every set has reported empty
when the walk ends.

A flush eviction is built exactly like the eviction of a victim, with one
eviction tracker and never a fold. Its tracker comes from the first allocation
slot (``vic.bl_tid`` follows ``alloc_tid[0]`` for a flush step), because the
step has no request of its own.

Checker
-------

``bzd_evict_chk`` is bound to ``bzd_evict`` and asserts the following.

================== ============================================================
Assertion group    Property
================== ============================================================
fold candidates    every candidate without an uncorrectable word is a valid EM
                   block with a valid region entry of the same owner and
                   region, and only with lazy merge on and a region size
                   above 1
way choice         a way is found only when needed, an invalid way is the
                   first one, a victim is eligible and follows the tree, and
                   nothing is found only when no way is free or eligible
fold               only into an unlocked, untouched target other than the
                   victim, and always when that is allowed
eviction tracker   kind, lock grain, pending targets and count match the
                   victim, and a region victim sends no snoop at S5
recovery tracker   every field as in the recovery table above, no snoop at S5,
                   an aligned address for a region entry, and a mask that is
                   not empty, lies inside the region and is the block's bit
                   for a block entry
pacer              every region victim BackInv has one mask bit inside the
                   captured blocks, no block is sent twice, the owner,
                   generation and address are the captured ones, the interval
                   holds, and an entry is free when a victim or recovery is
                   committed into it
recovery BackInvs  one target core, each core at most once, the captured mask,
                   address and generation, a new offer only when the hold
                   of its tracker was clear in the cycle before, and no offer
                   sooner than 511 cycles after the commit
================== ============================================================

``bzd_evict_flush_chk`` is bound to ``bzd_evict_flush``. It records every set
that reports empty and asserts that all 1,024 have when the walk ends, that a
step is taken only while offered, that every report has a step in flight, that
at most five steps are in flight, and that the cursor only steps up by one or
goes back to a set that still held a way.
