Trackers and retry queue
========================

``bzd_tracker`` holds the 64 transaction trackers and the 32-entry retry queue.
The pipeline allocates trackers at S5, searches them at S1 to S3 for locks, and
parks lookups that meet a lock in the retry queue. Response in passes every
acknowledgement and data message to the unit, which screens it against the
addressed tracker in the same cycle. When a tracker has every acknowledgement
it sends its follow-up, and once it also has its CompAck it retires and wakes
the retry entries that wait for it.

The unit is split into the pool (``bzd_tracker_pool``), the screen
(``bzd_tracker_screen``), the follow-up senders (``bzd_tracker_follow``), the
lock search (``bzd_tracker_search``), the recovery hold (``bzd_tracker_hold``)
and the queue (``bzd_retry_queue``). All tracker state is in flip-flops.

Tracker fields
--------------

Each tracker keeps the fields of ``bzd_trk_alloc_t`` as the allocation gave
them. The pending bitmaps and the count change as acknowledgements arrive.

=================== ======= ===============================================================
Field               Bits    Use
=================== ======= ===============================================================
active              1       Allocated and not yet retired
gen                 8       Generation, incremented at every allocation (0 after reset)
kind                3       Request, block victim, region victim or recovery
addr                42      Locked block, or the first block of a locked region
region_lock, rlog   1, 3    Region lock and its region size, fixed at allocation
set, way_mask       10, 16  Set and ways of the entries that the transaction involves
requester           7       Requester, or the owner of a region victim
txn, grant          8, 2    Requester's transaction id and the grant of the follow-up
follow              2       Follow-up: none, ReadSend, GrantM or forward
pending_cores       128     Cores that still owe an acknowledgement
pending_blocks      16      Region victim blocks still owed, or a recovery's mask, by block index in the group
sent_blocks         16      Blocks whose BackInv has left on snoop out, kept by the screen
sent_cores          128     Cores to which a snoop has left on snoop out, kept by the screen
count               8       Acknowledgements still owed
compack_due         1       CompAck expected and not yet received
data_sent           1       ``data_sent`` of the accepted FwdAck
follow_pend         1       Follow-up owed and not yet handed to its sender
=================== ======= ===============================================================

Allocation
----------

``srch.alloc_tid[0]`` and ``srch.alloc_tid[1]`` are the two lowest inactive
ids, and ``srch.alloc_gen`` shows the generation that each receives. Both and
``srch.free_count`` are read from the flip-flops, so they do not include the
tracker retiring in the same cycle, which ``srch.retiring`` shows. An
allocation is captured at the end of the cycle. Slot 1 must only be used
together with slot 0, and the lookup must not allocate more trackers than
``free_count`` shows. The lookup keeps to this by crediting trackers at issue,
as the pipeline notes describe.

A tracker allocated with a count of zero and a ReadSend or GrantM follow-up
owes that follow-up at once.

A recovery is allocated in slot 0 alone, with slot 1 unused. It takes its lock
whatever other trackers hold on its blocks, as the next section describes.

Lock search
-----------

The key given at S1 is registered and compared in the S2 cycle with every
tracker and retry entry. The results are registered and presented at S3, so
they include every allocation and park captured up to the end of the S1 cycle.
A tracker that retires in the S2 cycle is still reported.

============ ==================================================================================
Result       Meaning
============ ==================================================================================
blk_hit      An active tracker without a region lock holds the key's block. ``blk_wait`` is
             WAIT_TRACKER with its id, generation and set.
reg_hit      An active region lock contains the key's block under the tracker's own region
             size. ``reg_wait`` names it like ``blk_wait``.
way_lock     OR of the way masks of the active trackers of the key's set.
rq_hit       A retry entry older than the lookup holds the key's block or region under the
             current region size. For a retried lookup only entries older than its own count.
             ``rq_wait`` is the youngest such entry's wait condition, or WAIT_NONE when that
             entry is ready or in flight.
============ ==================================================================================

Several trackers can hold one block or region at once: region victims of one
region, one per owner, and a recovery beside the older trackers that it waits
for. ``blk_wait`` and ``reg_wait`` then name the lowest-numbered of them. The
lookup waits on that one and finds the next when it retries. Apart from
recoveries, no two active trackers without a region lock hold one block.

Recovery hold
-------------

A recovery locks its block, or every block of its region, from its decision
on, even where older trackers hold locks on those blocks (a request still
using the way, a victim, or an older recovery). Its BackInvs must not overtake
the grants, snoops and BackInvs of those trackers, so the unit holds each
recovery until every tracker that was active at its allocation and locks one
of its blocks has retired. Block locks count for their block and region locks
for every block of their region under their own region size.

``bzd_tracker_hold`` registers the lock of a recovery allocated in slot 0 and,
in the next cycle, compares it with every other active tracker. All of those
are older than the recovery, because an allocation of that cycle becomes
active only a cycle later, so one comparator row serves every allocation. The
matches are stored as a 64-bit wait set for the recovery's tracker. Each cycle
the set drops the trackers that are no longer active, and it never gains one.
A retired id thus leaves the set before a new use of it can become active.

``rcv.hold`` has one bit per tracker. It is high in the cycle after the
recovery's allocation and then while its wait set is not empty, and it falls
in the second cycle after the last tracker of the set retires. The eviction
unit's pacer reads it and sends no BackInv of that recovery while it is high.
Trackers allocated after the recovery never enter its wait set. Requests for
its blocks park on its lock through the search and the S5 lock broadcast, and
a victim taken later in the set (for example another owner's region entry of
the same region) does not hold it back. The wait sets add 64 times 64
flip-flops to the unit.

Acknowledgement screening
-------------------------

``ack.ready`` is high from the first cycle after reset. ``ack.accept`` is
decided in the cycle of ``ack.valid`` from the tracker that ``ack.tracker``
names. Every message needs ``ack.early`` low and that tracker to be active
with a generation equal to ``ack.gen``. The table gives the further
conditions. "Pending core" means that the source's bit is set in
``pending_cores``, and "sent core" that it is set in ``sent_cores``.

=========== ===================== ===================================================================
Message     Tracker               Accepted when
=========== ===================== ===================================================================
InvAck      request, no forward   pending and sent core, address equal, mask zero
InvAck      block victim          pending and sent core, address equal, mask equal to the
                                  tracker's ``sent_blocks`` (zero after Invs, the block's own bit
                                  after a BackInv)
InvAck      recovery              pending and sent core, address equal, mask equal to the
                                  recovery mask kept in ``pending_blocks``
InvAck      region victim         source is the owner, address equal to the region's first block,
                                  one-hot mask whose block is still pending and sent
FwdAck      request with forward  pending and sent core, address equal
FwdData     request with forward  pending and sent core, address equal
WbData      block victim          pending and sent core, address equal
WbData      recovery              pending and sent core, address equal for a block, or for a
                                  region, address in the 16-block group and its block set in
                                  ``pending_blocks``
WbData      region victim         source is the owner, address in the region's 16-block group, and
                                  that block still pending and sent
CompAck     any                   CompAck due, source is the requester, address equal
=========== ===================== ===================================================================

An accepted InvAck or FwdAck clears its pending bit and decrements the count. A
FwdAck also records ``data_sent``. An accepted CompAck clears ``compack_due``.
Data messages change no state. Every other message is rejected. A rejection
raises ``ev.rejected`` and writes a log record of type 6 (ELOG_ACK) with the
source and address, one cycle later.

A WbData is never accepted for a request tracker, because no snoop of a request
asks for a writeback and the data would reach the LLC.

A region recovery accepts WbData only for the blocks of its mask, not for every
block of its lock. The blocks left out are tracked by other entries, and the
recovery asks for none of their data.
A recovery never clears ``pending_blocks``, so a second WbData for a block of
the mask is accepted as long as its core has not sent its InvAck.

Snoop reports
-------------

A tracker accepts an answer only once the snoop that it answers has left the
slice. Otherwise an early InvAck to an eviction would release a block that its
holder may still have dirty, and the next GetS would read stale data from the
LLC. An early InvAck or FwdAck to a request would let the grant go out while the
snooped core still holds the block. A snoop handed to the snoop port is not
enough, because its flit can still wait there for a credit.

The protocol unit reports every snoop flit (Inv, FwdGetS, FwdGetM and BackInv)
that leaves on snoop out on ``sent`` (tracker id, generation, target core and
mask of the header), registered, so the report arrives in the cycle after the
flit. A report that names an active tracker with its own generation sets its
mask bits in that tracker's ``sent_blocks`` and its core's bit in
``sent_cores``. Allocation clears both. The screen compares against the bits
set up to the previous cycle. An acknowledgement that response in takes in the
cycle after the flit, which is the earliest a core can answer, reaches the
screen in the cycle after the report and is therefore judged against it.

The screen knows the cycle in which it screens a message, not the cycle in
which response in took it. A message can wait in the response-in event queue
behind a data message whose Write has not yet left the LLC port, and the
sent bitmaps can gain its snoop's report while it waits. Response in therefore
marks such a message as early, and the screen rejects it (type 6) whatever
the bitmaps show, so the tracker still awaits the real answer.

The same ``sent`` report goes to response in. In the cycle of the report it is
compared with every entry held in the event queue at the start of that cycle,
which are the messages whose last flit was taken in the cycle of the snoop's
flit or earlier. An entry written in the report's own cycle is written with
``early`` low, because its flit came a cycle after the snoop's and is the
earliest legal answer. An entry is marked when it is an InvAck, FwdAck, FwdData
or WbData with the report's tracker, generation and core, and one of the
following holds:

* the report's mask is zero (an Inv or a forward),
* the answer names no block, or
* the answer's blocks overlap the report's mask.

An InvAck names the blocks of its echoed mask and a WbData the block of its
address. A FwdAck or FwdData names none, since its mask is ignored on receipt.
A region victim, which snoops its owner block by block, is thus matched block
by block, and every other tracker, which snoops a core at most once, by core. A
CompAck is never marked. The mark stays with its entry until the entry leaves,
the queue keeps its entries in fixed slots so that a mark made in the cycle
the head leaves lands on the right entry, and reset clears every mark with the
queue. A marked data message is refused like any other, so its buffer is freed
and it queues no Write. The hold of acknowledgements behind Writes counts only
the Writes of accepted data.

A region victim reads ``sent_blocks``, since its BackInvs go one block at a
time to one owner. Every other tracker reads ``sent_cores``, since it sends at
most one snoop to each core: one Inv or BackInv per core for a block victim or
a recovery, one Inv per other sharer or one forward to the owner for a request.
A forward carries a zero mask, so its report sets no block.

The screen ANDs each tracker's pending bitmaps with its sent bitmaps before the
tracker multiplexer, and decodes a message with ``ack.early`` set as one that
no tracker awaits before it selects the result of the opcode, so the path from
the response-in event queue through screening to the free count gains no
gate. The sent bitmaps add 64 times 144 flip-flops to the unit.

Follow-ups
----------

When the count reaches zero, a tracker owes a follow-up if its follow field
asks for one. A ReadSend follow-up sends a ReadSend with the tracker's grant on
``fol.llc``. A GrantM follow-up sends GrantM on ``fol.rsp``. A forward sends the
ReadSend only when the FwdAck had ``data_sent`` 0. Each channel has its own
output register and a round-robin arbiter over the 64 trackers, and moves one
follow-up per cycle. The register holds its message until ``ready``.

Retirement
----------

A tracker is finished when its flip-flops show a count of zero, no CompAck due,
and no follow-up owed or waiting in an output register. One finished tracker
retires per cycle, chosen round robin from the tracker after the last one
retired. A tracker therefore retires in the cycle after its last message was
screened, or after its follow-up left, at the earliest. A message that response
in accepts is screened in the next cycle when no earlier message waits in the
response-in event queue, so a tracker whose last message is its CompAck retires
two cycles after response in accepted it.

``srch.retiring`` is high in the cycle of a retirement. It is built from the
flip-flops alone, so the issue stage can credit the retirement in the same cycle
without a path from acknowledgement screening. The id can be allocated in the
next cycle. Every tracker needs at least one accepted message on response in,
so one retirement per cycle keeps up with response in. The retirement is
broadcast to the retry queue in the next cycle with the tracker's id,
generation and set.

Retry queue
-----------

Each entry holds the parked request, its wait condition and its state.

========= ============================================================================
State     Meaning
========= ============================================================================
free      Not in use
waiting   Parked, waiting for its wake-up
ready     Parked, may issue
in flight Issued to S1 and not yet back at S5
========= ============================================================================

A park (``srch.park_valid``) takes the lowest free entry and makes it the
youngest. A retried lookup re-parks into its own entry (``srch.park_rq_valid``)
and keeps its age. The entry of a retried lookup stays in use while it is in
flight, so a retry never needs a free entry. ``srch.done_valid`` frees the
entry of a retried lookup that was decided.

At the park, the wait condition is checked against the tracker state of that
cycle, and the entry starts ready when:

* WAIT_TRACKER names a tracker that is not active with that generation,
* WAIT_SET names a set in which no tracker is active,
* WAIT_FREE finds at least two free trackers, or
* the condition is WAIT_NONE.

A tracker that retires in the cycle of the park is still active, so the entry
starts waiting and the retirement broadcast wakes it in the next cycle. A
tracker allocated in the cycle of the park counts as active too, so a request
that parks behind the recovery that its own lookup starts waits for that
recovery to retire.

A retirement broadcast readies every waiting entry that waits on that tracker
and generation, on its set, or for free trackers. ``srch.rq_valid`` presents
the oldest ready entry with its request, and ``srch.rq_ready`` moves it to in
flight. Ages are kept as a 32 by 32 matrix of older-than bits.

``srch.rq_free`` counts free entries. ``srch.rq_hold_new`` is high while any
entry waits with WAIT_FREE. ``srch.rq_pair`` is high when the oldest ready entry
parked with WAIT_FREE. Such an entry issues with two credits, one for its own
tracker and one for its eviction, and S1 holds until both are free, so neither
new requests nor younger entries take the trackers that it waits for.
``ctl.idle`` is high when no tracker is active and every entry is free.

Checkers
--------

``bzd_tracker_chk`` is bound to ``bzd_tracker`` and ``bzd_retry_queue_chk`` to
``bzd_retry_queue``. They assert the following.

* No two active trackers without a region lock hold one block, and two active
  region locks overlap only when both are region victims of different owners,
  unless one of them is a recovery that is younger than the other or the other
  is a region victim. A recovery is allocated in slot 0 with slot 1 unused.
* A recovery's hold is high while any older tracker whose lock shares a block
  with it is active, and high in any other cycle only when it was allocated in
  the cycle before or such a tracker was active in the cycle before. Ages are
  kept in the checker as a 64 by 64 matrix.
* An allocation takes only inactive ids, slot 1 only with slot 0, and never more
  trackers than are free. Its count equals the population of its pending bitmap.
* For every active tracker, the count equals the population of the pending
  cores, or of the pending blocks for a region victim. It falls by exactly one
  per accepted acknowledgement and, once zero, stays zero until retirement.
* A tracker retires only when it was finished at the start of the cycle, a
  follow-up is owed only at count zero, and ``srch.retiring`` frees exactly one
  id in the next cycle.
* A region victim clears a pending block, and accepts WbData for a block, only
  after a BackInv report for that block of its own use. Every other tracker
  clears a pending core, and accepts WbData or FwdData from a core, only after a
  report of its own use for that core.
* Every message on ``ack`` is accepted exactly when ``ack.early`` is low and the
  screening table awaits it from a live tracker.
* A follow-up is sent at most once per use of a tracker, only at count zero and
  when owed, and a tracker retires only after its owed follow-up has left.
* Follow-up messages hold until ``ready`` and name an active tracker and its
  generation.
* Retry entries are never lost (free count plus used entries equals 32), their
  ages form a strict order, every waiting entry has a live wake-up source, the
  issued entry is the oldest ready one, and ``srch.rq_pair`` shows whether it
  parked with WAIT_FREE.
* A waiting retry entry whose condition holds (its tracker and generation not
  active, no active tracker in its set, or at least two free trackers) is no
  longer waiting in the next cycle.
