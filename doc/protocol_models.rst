Protocol models
===============

Two Murphi models check the coherence protocol and its lookup pipeline. The
message model (``dv/formal/murphi/bzd_protocol.m``) holds the caches, the mesh
channels, the LLC bank and a directory slice that decides each request
atomically, as the interface specification describes it. The pipeline model
(``dv/formal/murphi/bzd_pipeline.m``) runs the lookup pipeline cycle by cycle and
compares every decision with an atomic directory. Both are as small as they can
be while requests still collide: three cores (two in the pipeline model), a
two-block region and a set of two ways.

Running the models
------------------

You need the checker ``rumur`` (the Debian package of that name). From the
repository root, run::

   make model

The target comes from ``dv/formal/murphi/model.mk``. For each model it
generates the checker's C source in ``build/murphi``, compiles it with
``-O2 -mcx16``, runs it and prints the number of states explored every
20 seconds. The full output goes to ``build/murphi/NAME.log``. A model fails
when a property or an assertion fails, when it deadlocks, when a cover point is
never reached, or when it runs past ``MODEL_TIME_LIMIT`` seconds (300 by
default). On a failure the rules of the counterexample are printed one per
line. The target installs nothing and fails at once when ``rumur`` is missing.

Results
-------

The results below were measured with ``make model`` on an 8-core machine shared
with other jobs (load average about 6), with the checker's default of one thread
per core.

============== ========== =========== ========== ==========
Model          States     Rules fired Check time Result
============== ========== =========== ========== ==========
bzd_protocol   1,636,054  5,297,956   46 s       no error
bzd_pipeline   4,558,652  9,054,775   52 s       no error
============== ========== =========== ========== ==========

The whole run took 3 minutes, of which about 80 seconds went to generating and
compiling the C. Another run at the same load took 78 s and 55 s to check, and
with a load average near 20 the check times were two to three times as long.

Message model
-------------

Contents
^^^^^^^^

The set has two ways and holds blocks A0 and A1 of region A and block B0 of
region B, with a region size of 2 and lazy merge on. Entries have the block and
region formats of the interface specification, with S and EM block entries and
region entries with an owner and a presence bitmap. The directory follows the
Requests table, including demotion, same-owner extension, stale Puts and
Upgrades, Gets from a sharer and the way reuse of GetM on an owned block. A
request that needs a new entry takes the way its own decision empties, else the
first invalid way, else a victim. The victim is any way that no tracker locks
and the decision does not touch, which stands in for the pseudo-LRU order. A
block victim in EM folds into its owner's region entry when that entry exists,
is not locked and is not touched. Otherwise block victims get an Inv per sharer
or one BackInv, and region victims get one BackInv per present block, sent one
at a time.

Three trackers hold block locks, region locks for region victims, and the way
of the entry that tracks their block. A request that meets a lock, or an older
waiting request for its region, parks in an age-ordered retry queue and wakes
when its tracker retires. Ready entries are retried oldest first and ahead of
new requests. Every snoop names its tracker, and every acknowledgement and data
message is screened against the tracker's pending set. One that the tracker does
not expect stops the check with an error, since legal traffic never produces
it. FwdData and WbData are written to the LLC before the acknowledgement behind
them counts, the LLC bank executes the commands of a block in order, and a
FwdAck with ``data_sent`` 0 is followed by a ReadSend with the grant of the
forward.

Each cache follows the Obligations of a cache section, with a writeback buffer
that holds a clean or dirty copy until PutAck and answers snoops from it. A
snoop that a cache state does not expect is an error. Snoops and acknowledgements
travel on one in-order channel per core and direction. Data travels on its own
channel and may overtake them.

Checks
^^^^^^

=================================== ==========================================================
Property                            How it is checked
=================================== ==========================================================
single writer or many readers       no core holds E or M while another holds the block
every load returns the last store   every copy carries whether it equals the last store, and
                                    every core in S, E, M or waiting on an Upgrade holds the
                                    last store. A GetM grant and an Upgrade grant must carry it.
tracking is a superset of caches    every holder is recorded as sharer or owner, or owes the
                                    acknowledgement of a snoop for that block
region bits                         a region bit is set only for a block that no other core
                                    holds, except a core that owes an acknowledgement for it
entry uniqueness                    a block is tracked by at most one entry, and an owner has
                                    at most one region entry per region
locks                               no two request or block-eviction trackers hold one block,
                                    and a request tracker locks the way that tracks its block
unexpected messages                 errors in the cache and tracker handlers
progress                            new requests can stop at any moment, after which every
                                    transaction must finish. A state short of quiescence from
                                    which nothing can fire is reported as a deadlock.
=================================== ==========================================================

The checker's own liveness properties were tried first for progress. On an
earlier pipeline model of 10 million states their proof step settled about
1,400 states a second, which puts one run at about two hours, so the drain
check stands in for them. It finds a transaction that can never finish,
but not one that an unfair order of events could starve.

Cover points show that each race the requirements name is reached: a GetS that
meets its region as the chosen victim, a PutM and a PutE that cross a
directory-induced BackInv, a merge target locked by another tracker, PutE and
PutM crossing FwdGetS and FwdGetM, a demotion while the owner's Put is in
flight, and an Upgrade that crosses an Inv. Further cover points reach folds,
stale Puts, an Upgrade served as GetM, every way locked, and a CompAck that
arrives ahead of the FwdAck.

What it leaves out
^^^^^^^^^^^^^^^^^^

A first version, in which every message travelled through the mesh and
evictions did not count toward the limit on transactions, had explored 18.7
million states after 15 minutes without finishing. The model was cut down as
follows.

* At most two transactions run at once, counting each core that waits on a
  request or Put and each eviction tracker. Each core has at most one request or
  Put outstanding and uses at most two lines. Every race above needs only two.
* Block B0 is only written (GetM and PutM). It serves as the second region that
  fills the set. Region A gets every request.
* Requests reach the slice when they are sent. A request delayed in the mesh
  behaves as one sent later, and a request that meets a lock still waits in the
  retry queue. While the retry queue has a ready entry, cores do not send.
* GrantM, PutAck and CompAck take effect when they are sent. The tracker's lock
  covers them, so their delay cannot change a decision. Data from the LLC bank
  or an owner does travel, which keeps a CompAck able to overtake a FwdAck.
* A core stores when it gets M. The silent change from E to M is left out,
  because the slice cannot tell it from an M grant.
* With three trackers and two transactions, no request ever waits for a free
  tracker. The pipeline model covers that path.
* Hostile messages, ECC errors, modes, flush, reset, hashing, region sizes other
  than 2, lazy merge off and the pacing interval are not modelled.

Pipeline model
--------------

Contents
^^^^^^^^

The model holds one set of two ways in one bank, blocks A0, A1 and B0 as in the
message model, two cores, two trackers and a retry queue of three entries. A
lookup issued in cycle ``t`` is in S1 in ``t`` and in S5 in ``t+4``. The set is
read at S1, and S5 captures a write record that waits in a write buffer of one
record per way until a cycle without a read drains it into the array, after
which it is kept in a history for two cycles. The history stands for the lane
select of the slice, which keeps a lane that drains in a lookup's S2 cycle
selected for its S3 unless a capture of that cycle replaces it. The slice
keeps no record after that. A lookup whose read missed a record drained in its
S2 cycle is the only one that needs it, and every older drain is in the word
it read, so the longer history of the model selects the same records. The
decision itself is the same
directory decision as in the message model. Tracker allocation and parks happen
at S5, as in the Pipeline timing section of the microarchitecture notes.

The hazard scheme is exactly the five rules of the Hazards section:

1. At S3 a lookup takes the youngest record for each way from the buffer and
   the history.
2. At S4 it takes the entries written by the decision in S5 and by the decision
   that left S5 a cycle before.
3. Every allocation and park at S5 marks the lookups in S2 to S4 that match it
   (block, region for region locks and parks), and allocation way locks are
   added to their locked ways. The search at S2 samples the trackers and retry
   queue as they stand then.
4. A lookup at S4 whose block or region is evicted, folded or demoted by the
   decision in S5 parks.
5. S1 holds new requests when free retry entries or write slots are fewer than
   the lookups in flight plus one, and while the oldest retry entry waits for
   free trackers. A lookup that finds too few free trackers at S4 parks. The
   free count at S4 leaves out the trackers that the decision in S5 takes in the
   same cycle (finding 1).

Checks
^^^^^^

A reference directory is updated at every decision. At S4 the model asserts
that a lookup that does not park on a lock sees exactly the reference set, that
every lock the reference holds for its block or region marks it, that no older
request for its block is still undecided, and that its victim is no way locked
by a tracker or by the decision in S5. At S5 it asserts that the trackers it
allocates are free. No two trackers may lock one block, and when the slice is
idle, the array must equal the reference. A parked request that can never be
decided leaves nothing but idle cycles once its burst is over, which the
checker reports as a deadlock.
Cover points show that each bypass changes an entry, that the broadcast marks a
younger lookup, that two bypassed decisions write one way, and that evictions,
folds, demotions, parks on every cause and retried decisions happen.

Traffic
^^^^^^^

While the slice is idle (no lookup in flight, no tracker active, empty retry
queue and write buffer), any sequence of atomic decisions builds the starting
set. A burst then injects two requests at a gap of one to four cycles, or three
requests within four cycles, from any core to any block, and the burst runs
until the slice is idle again. A request is legal for the atomic directory when
it is issued: a Put comes from a recorded holder, and a Get from a core that
holds nothing. A GetM from a sharer writes its entry as a GetM from another core
does, so it is left out. Trackers retire at any time while no lookup is in
flight.

What it leaves out
^^^^^^^^^^^^^^^^^^

* Bursts of four or five lookups, and triples spread over more than four cycles.
  Every pair and triple in which all lookups can see each other is included.
* Retirement while lookups are in flight. It can only remove a lock that a
  lookup sampled, which then parks and is ready at once.
* Banks, ECC and correction writes, egress slots, the reset walk, internal
  operations, the pseudo-LRU state and hostile requests. A correction write
  that meets a bypassed decision of its set is covered by the lookup testbench
  instead, with a corrected error in the entry that the decision writes.
* The issue hold never binds. A burst has at most three lookups and the retry
  queue three entries, and one set cannot fill the write buffer. A model run
  without the in-flight term of the hold explored the same states.

Each rule is needed
^^^^^^^^^^^^^^^^^^^

A copy of the model with one rule removed was run for each rule. Every removal
is caught except those of victim collision and of the in-flight term of the
issue hold.

============================================ ===========================================
Rule removed                                 First failure
============================================ ===========================================
S3 patch from the buffer and the history     decision sees a set that differs
S3 patch from the history only               decision sees a set that differs
S4 bypass of the decision in S5              decision sees a set that differs
S4 bypass of the decision out of S5          decision sees a set that differs
lock broadcast of request trackers           lock missed
lock broadcast of eviction trackers          lock missed
way lock broadcast                           way of an older decision chosen as a victim
park broadcast                               request passed an older request for its block
older retry entries in the S2 search         request passed an older request for its block
S4 count less the allocations in S5          tracker pool overdrawn
victim collision                             none, see finding 5
in-flight term of the retry hold             none, the hold never binds
============================================ ===========================================

A similar run of the message model with one rule removed each time catches a
WbData or FwdData not written before its acknowledgement (stale data), a
FwdAck with ``data_sent`` 0 that sends no ReadSend (deadlock), a tracker that
retires before the CompAck (a FwdGetS reaches a core still waiting for its
data), request trackers without block locks, a demotion that keeps the region
bit, a victim in a locked way, and Puts that ignore locks. Folding into a
locked region entry is not caught, see finding 6.

Decisions in the models
-----------------------

The specification leaves the following to the model writer. Each choice is
made in both models.

* A request that parks behind an older waiting request for its region takes that
  entry's wait condition. If that entry is being retried, the request is ready
  at once and meets the entry again when it is retried.
* The retry queue is matched at region grain, as the park broadcast of the
  microarchitecture notes is.
* A decision that empties the region entry it hits puts its new entry in that
  way, before the first invalid way. The interface specification names only the
  first invalid way, and the lookup unit notes make the same choice as the
  models. Ways are not visible at the ports, so only the victim order depends
  on it.
* A fold target that the decision itself touches is treated as locked. At a
  region size of 2 this case cannot occur.
* Data is a flag per copy that says whether it equals the last store. This is a
  version number with every older version merged, which is exact for the check
  that a load returns the last store.

Findings
--------

=== ============================================== ======== =======================================
No. Finding                                        Severity Proposed change
=== ============================================== ======== =======================================
1   S4 tracker count misses the allocation in S5   major    state the subtraction in rule 5
2   Upgrade crossing an Inv may get Data from an   minor    correct the sentence in Obligations of
    owner                                                   a cache
3   The invariants of the harness do not hold      major    exempt cores that owe a snoop
    while a snoop is pending                                acknowledgement
4   A region victim's lock can cover a block that  minor    define the tracker property on locked
    a request tracker holds                                 targets
5   Victim collision catches nothing that rules 2  note     keep or drop, no correctness change
    and 3 miss
6   Evicting instead of folding into a locked      note     keep or fold, no correctness change
    region entry is not needed for coherence
7   The wait condition of a request parked behind  minor    state it in the ordering rules
    an older waiting request is unstated
=== ============================================== ======== =======================================

1. Tracker count at S4. Rule 5 lets S4 compare the trackers a decision needs
   with the free count. The decision in S5 takes its trackers only at the end
   of its cycle, so two lookups a cycle apart can both take the last free
   tracker. Counterexample: two trackers free, one core sends GetS B0, GetS A0
   and GetS A1 in three consecutive cycles. The third passes S4 while the first
   two still count one tracker free, and at S5 the pool is empty. The fix is for
   S4 to subtract the allocations of the decision in S5 from the free count, as
   ``doc/pipeline.rst`` already describes. The Hazards section of the
   microarchitecture notes should say so.
   Test ``murphi_tracker_last_free``.
2. Upgrade crossing an Inv. The Obligations of a cache say that such a core
   receives Data with grant M from the LLC bank. When the Upgrade is then
   served as GetM and finds a new owner (another core's Upgrade or GetM won),
   the Data comes from that owner after a FwdGetM. The sentence should name
   both sources. Test ``murphi_upgrade_crossing_inv``.
3. Invariants. A decision changes the record before its snoops arrive, so
   while a FwdGetM or Inv is in flight, a core holds a block that the record no
   longer shows, and a region bit can be set for a block that the old owner
   still holds. The superset and region-bit invariants of the harness must
   exempt a core that owes an acknowledgement for the block. Test
   ``murphi_invariant_pending_snoop``.
4. Region victim over a locked block. A region entry is an eligible victim when
   its own way is unlocked, even while another block of its region is locked by
   a request tracker whose entry lives in another way. Both trackers then lock
   that block. Counterexample: core 1 holds A1 in its region entry, core 2's
   GetS A0 has created a region entry of its own and waits for its CompAck, and
   core 0 sends GetM B0, which evicts core 1's region entry while core 2's
   tracker holds A0. Nothing breaks, but the formal property that no two
   trackers hold one block must count a region tracker only for its present
   blocks. Test ``murphi_region_victim_overlap``.
5. Victim collision. Without rule 4 the pipeline model finds no violation.
   Evictions lock through the broadcast, and folds and demotions reach a younger
   lookup through the bypass. The rule costs only retries.
6. Locked merge target. The message model finds no violation when a block
   victim folds into a region entry that a tracker locks. The rule to evict
   instead costs a directory-induced invalidation. If it exists for a reason
   outside the protocol, the specification should say which.
7. Wait condition. The ordering rules say that a request behind an older
   waiting request for its block or region waits, but not on what. The models
   take the older entry's condition, or ready at once when that entry is being
   retried, as the microarchitecture notes do for the park broadcast.

Directed tests
--------------

Each counterexample and each named race is written up in
``dv/tests/cases/murphi_NAME.txt`` as a message sequence for the top-level
harness. The files name blocks A0, A1 (one region) and B0 (another region of
the same home and set) and cores 0, 1 and 2, and give the expected outcome from
the atomic directory.

============================== ==============================================
File                           Case
============================== ==============================================
murphi_tracker_last_free       finding 1
murphi_upgrade_crossing_inv    finding 2, Upgrade crossing an Inv
murphi_invariant_pending_snoop finding 3
murphi_region_victim_overlap   finding 4
murphi_second_sharer_victim    second sharer while its region is the victim
murphi_putm_crossing_backinv   PutM crossing a directory-induced BackInv
murphi_merge_target_locked     merge target locked by another tracker
murphi_pute_crossing_fwdgets   PutE crossing FwdGetS
murphi_demotion_put_in_flight  demotion while the owner's Put is in flight
murphi_pipe_wbuf_patch         S3 patch from the write buffer
murphi_pipe_history            S3 patch from the history
murphi_pipe_bypass_one         S4 bypass of the decision in S5
murphi_pipe_bypass_two         S4 bypass of the decision out of S5
murphi_pipe_lock_broadcast     lock broadcast of a request tracker
murphi_pipe_evict_broadcast    lock broadcast of an eviction tracker
murphi_pipe_way_lock           way lock broadcast
murphi_pipe_park_broadcast     park broadcast
murphi_pipe_retry_order        older retry entry found by the search
============================== ==============================================
