Lookup pipeline
===============

``bzd_lookup`` decides requests in five stages, issues at most one lookup per
cycle and never stalls once a lookup has issued. The rate that the array banks
allow is given in the interface specification, section "Performance". A lookup
reads its set at S1 and writes it after S5, so up to four older decisions to
the same set can still be on their way to the array while it runs. The
bypasses and holds below close that gap. They are the scheme of the Hazards
section of the microarchitecture notes, and this page describes how it is
built.

Stages
------

============ =================================== ==========================================
Stage        File                                Work
============ =================================== ==========================================
S1 issue     ``bzd_lookup_issue.sv``             retry entry, new request or flush step,
                                                 issue hold, address map, array read,
                                                 tracker search
S2 read      ``bzd_lookup_s3.sv``                lock and park capture
S3 compare   ``bzd_lookup_s3.sv``                patch with the decision in S5, owner of
                                                 each way, lock and park capture, search
                                                 result, fold candidates
S4 decide    ``bzd_lookup_bypass.sv``,           patch with the decision in S5, classify,
             ``bzd_lookup_decide.sv``,           decision table, conflict check, way
             ``bzd_lookup_flush.sv``             choice, new entries, flush step
S5 commit    ``bzd_lookup_commit.sv``            write record, pseudo-LRU, tracker
                                                 allocation, park, messages, events, trace
============ =================================== ==========================================

The decision table is ``bzd_proto_decide`` in ``rtl/protocol``. It is
combinational, is instantiated in ``bzd_protocol`` and is reached at S4 through
``bzd_decide_if``. Its rows are the Requests table of the interface
specification. For a block hit the lookup passes the sharer vector and, for an
EM entry, the owner, which S3 encodes for every way. For a region hit it passes
the region owner and a zero sharer vector. Two cases that the specification
leaves open are decided as follows:

* An Upgrade that is served as GetM is logged as stale type 8, also when the
  requester is the recorded owner.
* Every decided request that finds a region bit counts as a region hit, Puts
  included.

Issue
-----

S1 takes the oldest ready retry entry if there is one, else a new request,
else a flush step of the walk. With
``n`` lookups in S2 to S5, S1 issues nothing while the array runs its reset walk,
or when any of these is true:

* fewer than ``2(n+1)`` free snoop slots in the egress decision queue,
* fewer than ``n+1`` free response or LLC slots,
* fewer than ``n+1`` free write records in the array's write buffer.

A new request also needs more free retry entries than there are new requests
in S2 to S5, and it waits while the tracker unit asserts ``rq_hold_new``. A
retried lookup never needs a new entry, because it parks again into its own.
A flush step never parks, so it needs none either.

Flush steps
-----------

A flush step carries no request. Its key has the ``flush`` bit set, the set
named by the walk, and a zero tag and request. It reads the set and runs the
search like any lookup, and it passes S2 and S3 unchanged. At S4
``bzd_lookup_flush`` decides it beside the normal decision, and the S5
register takes its record instead of the normal one. The step ignores the
search result, the captured matches and the decision table.

The step takes the lowest way of the bypassed view that is valid and is
neither locked by the search nor locked or evicted by the decision in S5. It
needs one tracker, which it claims at S4 by the rule of an eviction's second
tracker (``lkp_credit_spare``, see Tracker credits) and carries as a credit to
S5. It reports retry when no credit is spare. An evicted way is written as all zeros through the new-way slot, so the younger
steps of the same set see it as invalid through the normal bypass, and the
eviction tracker is allocated in slot 0. The step writes no pseudo-LRU state
and sends no message of its own. The eviction's Inv or BackInv goes out as
for any victim, and a region victim goes to the pacer. The decision counts no
lookup.

When the bypassed view holds a lost body, the step evicts nothing. It
recovers the lowest lost body exactly as a request does (see Uncorrectable
ways) and reports retry, so that the walk visits the set again. It also reports
retry when it finds no spare credit for the recovery tracker, and then writes
nothing. The recovery tracker takes slot 0, as the eviction tracker of a step
does. A lost key never stops the step. The step invalidates the lowest lost
key beside its eviction, and it reports the set as empty when every other way
is invalid or has a lost key, because a hard fault in the key would otherwise
keep the walk on that set forever.

The outcome (evicted, empty or retry) is registered and reported to the walk
in ``bzd_evict`` one cycle after S4. ``ctl.pipe_empty`` is high when no lookup
is in S2 to S5, which the drain of a mode change needs. It leaves out S1,
because nothing issues once request in, the retry queue and the walk are
empty, and because the LLC Flush request would otherwise depend on the issue
hold.

Tracker credits
^^^^^^^^^^^^^^^

Trackers are credited at S1. A GetS, GetM or Upgrade takes one credit when it
issues, and a retry entry that waited for free trackers (``srch.rq_pair``) takes
two, one for its own tracker and one for the eviction that made it wait. Puts
take none. The credits of a lookup travel with it (``key.credits``) and are held
until it leaves S5. In that cycle a decided lookup takes its ids from the free
pool and a parked one returns its credits, so the count of free trackers and the
sum of the credits in flight (``reserved``) change in the same edge.

A lookup issues only when its credits fit:

``credits <= free_count + retiring - reserved``

``free_count`` counts the inactive trackers and ``reserved`` the credits of the
lookups in S2 to S5, both from flip-flops. ``retiring`` is high when a tracker
retires in this cycle. Its id is free from the next cycle, and the lookup that
takes the credit allocates four cycles later, so a retirement is credited in
its own cycle and no free tracker sits idle while a request waits. A retry entry that is short of
credits holds S1, so the trackers that retire go to it before any younger entry
or new request.

Only the second tracker of an eviction is checked at S4. A lookup that holds one
credit and evicts takes a second one when

``free_count >= reserved + s1 + 2``

where ``s1`` is 1 while the oldest ready retry entry waits for two credits and 0
otherwise, so the credit is left over even if S1 takes its most in the same
cycle. The check leaves ``retiring`` out to keep the tracker unit out of the S4
loop. A lookup that finds no spare credit parks with ``WAIT_FREE`` and returns
its credit. When the entry is retried it issues with two credits, so it cannot
be short again at S4. Every other tracker that a lookup claims at S4 uses the
same rule (``lkp_credit_spare``): the tracker of a flush step, and the recovery
tracker of a Put or flush step. A request that holds a credit hands it to the
recovery tracker instead.

The credit rule cannot deadlock. Every active tracker finishes on messages of
response in, on follow-ups to the LLC port or response out and on the BackInv
pacer. None of them waits for request in or for S1, and response in has buffers
of its own. A request held at request in therefore only delays the Puts and
other requests behind it, and every acknowledgement, CompAck and writeback
still arrives, so trackers keep retiring. While S1 holds, the lookups in flight
leave S5 within four cycles and ``reserved`` falls to zero. S4 never takes the
credits that the oldest retry entry waits for, and S1 serves that entry before
any other, so it issues at the latest once enough trackers have retired. A held
new request issues in the same way once no retry entry is ready. A Put that
waits behind a held request issues in the next cycle after it.

Bypass
------

A lookup in S3 sees the array as it was after every record captured up to the
end of its S2 cycle. Two decisions are missing. Both are taken from S5, where
each decision keeps its write record as registers:

* At S3 the lookup takes the full entries that the decision now in S5 writes to
  its set, and compares them against its own key. This covers the decision that
  leaves S5 a cycle before the lookup reaches S4.
* At S4 it takes the entries of the next decision in S5 in the same way. To
  keep the S4 loop short, the compare results at S4 come from the decision's
  three changed slots (the new entry, the updated hit entry and the extended
  region entry) instead of from all 16 ways.

A fold target keeps its compare results at S4. A lookup on the folded block
parks on the fold collision described below, and any other block of the region
compares the same either way. The pseudo-LRU state is bypassed the same way as
the entries.

A corrected way that either bypassed decision writes is no longer corrected
for this lookup. S3 clears the flag for the ways of the decision in S5, and S4
clears it for the ways of the next one (``corr`` in ``bzd_lookup_bypass``).
The lookup then does not write the way back, because the write-back would
rewrite it with the entry read from the macro and undo the newer decision. The
decision's own record rewrites the whole word, so the error is still removed.
Both masks come from registers of S5, so the S4 loop is not lengthened.

Locks and parks
---------------

Every tracker allocation and park at S5 is compared with the lookups in S2, S3
and S4, in tag and set terms.

================================== ============== ==============================
Made at S5                         Match          Wait condition of the younger
================================== ============== ==============================
request tracker (slot 0)           same block     that tracker and generation
eviction tracker (slot 1)          same block, or that tracker and generation
                                   same region
                                   for a region
                                   victim
recovery tracker (slot 0)          same block, or that tracker and generation
                                   same region
                                   for a region
                                   entry
park                               same region    the same condition
fold (S4 only)                     same block     ``WAIT_NONE``
================================== ============== ==============================

S2 and S3 keep the first match in a sticky flag, together with the way locks of
allocations to the same set. A park holds back only new requests. A retried
lookup is older than any request that parks ahead of it, and its own search
already reports older retry entries.

At S4 a request lookup parks on the first of: no spare credit for a recovery
tracker (``WAIT_FREE``), a block lock, a region lock or an older retry entry
from the search, a captured match, a match with the decision in S5, the
lookup's own recovery (see Uncorrectable ways), no way for a new entry
(``WAIT_SET``), and no spare credit for an eviction tracker (``WAIT_FREE``).

A recovery in S5 is matched at S4 on ``covers`` instead of the compare
results, because S3 clears the compare results of an uncorrectable way.

Way choice
----------

A decision that needs a new entry takes, in this order, the hit region entry
that it empties, the first invalid way, or the victim chosen by ``bzd_evict``.
For the victim choice the lookup marks as locked the ways of the search, of the
captured allocations, of the allocation in S5 and of uncorrectable errors. It
marks as touched only the ways that it hits after the bypass. A way that an
older decision has just written can still be the victim, because the lookup
sees its new entry and the eviction is built from that entry.

Folds are judged on the patched entries. S3 searches the fold candidates on the
entries that it has patched with the decision then in S5, so every EM block
entry knows the region entry of its owner and region, if there is one. At S4 a
candidate is dropped when the decision now in S5 replaced its target with a new
entry or emptied it. A target that this decision extended, folded into or
cleared a bit of keeps its owner and region, so it still takes the fold.
``bzd_evict`` drops the fold when the target is locked, in error or hit by the
lookup itself. A victim is evicted when ``bzd_evict`` reports ``ch_evict``
without ``ch_fold``, and folded when it reports ``ch_fold``.

A decision needs one tracker for a GetS, GetM or Upgrade and one more for an
eviction that is not a fold. The first was credited at S1, and the second is
taken at S4 as described under Issue.

Commit
------

S5 drives the registered decision. The write record holds the changed ways and
the corrected way that the array chose, unless a bypassed decision writes it,
so that a corrected word is written back even when the lookup parks. A
write-back carries the entry of the S4 view, which for a way changed by this
decision is its new entry. A new region entry is written with the region block index of
its tag cleared, and an invalidated entry is written as all zeros. A way
that a lookup recovers or invalidates is also written as all zeros. The tracker
count of pending snoops is computed here from the registered targets, which
keeps the population count out of S4.

The internal signal ``trace`` describes the lookup in S5 for testbench
monitors. ``victim_addr`` is rebuilt from the victim entry, and the bound
checker compares it with the address that ``bzd_evict`` builds.

Checker
-------

``bzd_lookup_chk.sv`` is bound to ``bzd_lookup``. It rebuilds the number of
lookups in flight from the issue handshakes alone and asserts the following:

* no lookup issues while the hold applies,
* a lookup issues with the credits that its kind needs and only when they fit,
  the credits in flight never exceed the free trackers, and a decision never
  allocates more trackers than its credits,
* at S4 at most one entry tracks the block, a block tracked by a block entry
  never has a region bit, and an owner has at most one region entry for the
  region,
* the trace follows the issued request by four cycles and agrees with the
  parks, allocations, messages and events of S5, and its victim address is the
  one that the checker rebuilds from the victim way's key,
* a flush step issues only when no retry entry or request is offered, and at
  S5 it never parks, counts no lookup, sends nothing of its own and allocates
  only an eviction or recovery tracker, in slot 0,
* the messages and write records pushed at S5 never exceed the free counts
  sampled at issue, less the pushes of the older lookups,
* a lookup that recovers a lost body parks (a flush step does not), decides
  and sends nothing, and allocates only the recovery tracker, in slot 0, with
  ``vic.bl_commit`` and ``vic.bl_recover`` set, and the trace's victim fields
  name the tracker's address and BackInv mask.

``bzd_lookup_commit_chk.sv`` is also bound to ``bzd_lookup``. It asserts that a
write record never writes back a corrected way that a record of the two cycles
before wrote for the same set, that a decision changes at most three ways and
writes back at most one, that a record fits the four lanes of the write
buffer, and that a lookup invalidates at most one lost body and one lost key,
writes them as all zeros, decides nothing beside a recovery and writes back no
corrected way beside an invalidated key.

Uncorrectable ways
------------------

S3 marks a way as uncorrectable when the array reports ``ECC_UE_BODY`` (a lost
body) or ``ECC_UE_KEY`` (a lost key) for it and the record of the decision in
S5 does not rewrite it. S3 clears the compare results of such a way, so it
never matches, and S4 treats it as locked, so it is never a new way, a victim
or a fold target. S3 also matches the lookup's block against the key of every
way alone (``covers``), which still names the block or region of an entry whose
body is lost.

A lookup whose bypassed view at S4 holds a lost body recovers the lowest one
and decides nothing else. It allocates the recovery tracker in slot 0 and
drives the entry as read on ``vic.bl_victim``, with its address, the recovery
mask, the tracker's id and generation, ``vic.bl_recover`` and ``vic.bl_commit``.
``bzd_evict`` builds the tracker (``TRK_RECOVER``) and passes it to the pacer, which
sends the BackInvs to every core. The lookup sends no message of the decision
table, counts no lookup and writes no pseudo-LRU state. A request or Put is
parked. It waits on the recovery tracker when ``covers`` shows its block inside
the lost entry's block or region. Otherwise it waits on its own conflict if it
has one, and on nothing (``WAIT_NONE``) if it has none, so it re-issues at once
and is decided on the repaired set.

The recovery tracker is one tracker claimed at S4. A request hands over the
credit that it took at S1. A Put claims one by ``lkp_credit_spare``. When none
is spare, the lookup writes nothing and parks with ``WAIT_FREE``, even when it
also meets a lock, so that it returns with two credits and one of them is
certain to be free for the recovery.

A lost key cannot be recovered, because the address of the entry is unknown.
The lookup that meets one invalidates the lowest lost key, beside its recovery
if it has one, and otherwise beside its own decision. A request or Put with no
lost body in its set is therefore decided in the same lookup, with every lost
key treated as locked, or parked only for a reason of its own. The lost key is
no reason to park, because a hard fault in both key copies returns after every
write and would send the request round the retry queue forever. The trace
shows ``uncontained``, and nothing is allocated for the key.

The write record holds the invalidated ways, written as all zeros. A recovery
writes its lost body and either one lost key or at most one corrected way. A
decision that invalidates a lost key writes at most its three changed ways and
that key. Its corrected write-back is dropped to stay within the four lanes,
and the array offers the corrected way again to a later lookup.

Younger lookups see the invalidated ways as invalid and clean through the
normal bypass, so the lookups one and two cycles behind do not take them again,
and the next lost body of the set is taken by the next lookup. The recovery
tracker is broadcast from S5 like an eviction tracker, with the lost entry's
tag, so that a younger lookup on any block of its block or region parks on it,
whatever block the recovering lookup asked for. At S4 the match uses ``covers``
of the recovered way. A recovery does not lock the way (the tracker's way mask
is zero), so a younger miss can take the way at once.

The decision trace shows a recovery and an invalidation as follows.

====================================== =========================== ===========================
Field                                  Recovery                    Invalidation of a lost key
====================================== =========================== ===========================
``recover``                            1                           0, or 1 beside a recovery
``uncontained``                        1 when it also invalidates  1
                                       a lost key
``parked``                             1, or 0 for a flush step    as decided
``victim_region``                      format of the entry         as decided
``victim_addr``                        address of the tracker      as decided
                                       (first block of a region)
``victim_mask``                        mask of the BackInvs        as decided
``victim_owner``, ``evict``, ``fold``  0                           as decided
====================================== =========================== ===========================

Limits
------

The pipeline assumes that the retry-queue search of a retried lookup reports
every older entry for the block or region, including entries that are in the
pipeline at the time.

A flush step invalidates one lost key per visit and reports a set whose other
ways are invalid or have lost keys as empty. When a set holds several lost
keys, the others stay in the array across the mode change and are invalidated
by later lookups, each of which counts the error again.
