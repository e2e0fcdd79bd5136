Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
who received only the requirements and the plan. They worked concrete cases
through it (operations that meet on one state, full queues, errors and resets
in mid-operation) and recomputed its budgets. A second review of the plan
followed later in the same way. Every fault that held is listed below with its
failing case, its severity, the fix and the test or run that covers it.

The tests are named as ``make test-NAME`` runs them, and ``make model`` runs the
two protocol models. A finding whose fix is not built yet is marked so, and the
same item stands in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A PutE two lookups behind a same-owner extension of the same set wrote the
       region entry without the extended block, so the block became untracked.
       Two misses two cycles apart could also take one invalid way.
     - critical
     - S4 takes the structural results of the previous decisions to the set and
       S5 their full entries (doc/pipeline.rst).
     - ``make model`` (pipeline model), ``lookup_unit`` same-set cases at gaps 1
       to 4, ``top_directed``
   * - R2
     - A GetS two to four lookups behind a GetM of the same block had searched
       the trackers before the GetM's tracker existed and forwarded to a core
       without data.
     - critical
     - Every allocation and park at S5 is broadcast to the lookups in S2 to S4.
     - ``make model``, ``lookup_unit`` same-block cases at gaps 1 to 4,
       ``top_directed``
   * - R3
     - With the retry queue full or a bank's write buffer nearly full, the
       in-flight lookups could overflow them.
     - critical
     - S1 holds when free retry entries, egress slots or write slots are fewer
       than the lookups in flight plus one.
     - ``lookup_unit`` issue-hold cases, the write-buffer occupancy assertion in
       the array checker, ``top_directed`` (48 GetMs to one block with same-bank
       traffic). The storm test is not built yet.
   * - R4
     - A CompAck that beat the owner's FwdAck was dropped and the tracker hung.
     - critical
     - A request tracker accepts its CompAck in any phase and retires when the
       count is zero and the CompAck has arrived.
     - ``tracker_unit`` (CompAck first), ``top_directed``, ``top_random``
       (cover point: CompAck first)
   * - R5
     - A hostile PutM from a sharer removed it while its cache kept the block,
       and a later Upgrade made a writer beside a reader.
     - critical
     - A Put that does not match the record changes no state.
     - ``top_directed`` (Puts from sharers), ``top_random`` (hostile traffic)
   * - R6
     - A duplicate InvAck delayed past its tracker's reuse cleared a pending
       bit of the next use.
     - critical
     - Snoops carry tracker id, generation and address, and screening checks
       them and the source.
     - ``tracker_unit`` (delayed duplicate), ``top_directed`` (duplicate and
       stale-generation acks)
   * - R7
     - Recovery of an uncorrectable region entry released the region after one
       ack per core while writebacks were still coming.
     - critical
     - BackInv carries a block mask, and each core writes back every dirty block
       of the mask before its single InvAck.
     - ``top_ecc_recovery`` (full dirty 16-block region), ``tracker_unit``
       (127 InvAcks keep the recovery, the 128th retires it)
   * - R8
     - A 5-flit Write on the LLC port delayed a ReadSend to 11 cycles.
     - major
     - The LLC port carries a whole block per beat.
     - ``top_perf`` (first LLC command beside writebacks)
   * - R9
     - Reserving two trackers per in-flight lookup cut the occupancy for one
       request per cycle to about 54 cycles.
     - major
     - One credit per request at S1 and the eviction's second tracker checked at
       S4, as built in the change below.
     - ``top_throughput`` occupancy sweep, ``lookup_unit`` credit rates
   * - R10
     - A stream whose sets fall in one bank ran at half rate.
     - major
     - The bank is an XOR fold of the set index, and the one-bank rate is the
       stated budget.
     - ``top_throughput`` (stride of four sets, one-bank stream), ``lookup_unit``
   * - R11
     - Requests held in the mesh across a mode switch were judged under the new
       mapping while another slice still tracked the block.
     - critical
     - Two-phase switch with Error (wrong home) for late misrouted requests.
     - ``top_modes`` (five mode changes under traffic with requests held across
       each switch and re-sent to the new home), the ``top_suite_*`` runs
   * - R12
     - A reset of the slice alone desynchronized credits and decoded a PutM tail
       as a header.
     - major
     - Head and tail markers, drop until a head, credits reset with the link
       partners.
     - ``top_reset`` (resets in traffic and inside a PutM, a WbData and a
       FwdData, credits after reset), ``tracker_unit`` and ``lookup_unit``
   * - R13
     - The drain passed while a paced region eviction still had writebacks in
       flight.
     - major
     - Flush only when every tracker is idle and every Write has its WriteDone.
     - ``top_modes`` (a flush that ends with a full dirty 16-block region at
       PACE 40 still writing back), the Flush assertion of the csr checker
   * - R14
     - A mode write in the first cycle after reset started a flush over
       unwritten sets.
     - minor
     - Nothing issues during the reset walk, and a mode write during it is
       refused.
     - ``top_reset`` and ``top_modes`` (a MODE write in the first cycle after
       reset is refused with PSLVERR, counted and logged)
   * - R15
     - Legal Put crossings filled the error log and raised the interrupt.
     - minor
     - Stale events have their own counter and interrupt enable.
     - ``top_random`` and ``top_quiet`` check CNT_STALE, CNT_REJECT, the log and
       IRQ_STATUS against the model.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Two misses to one full set one cycle apart. The younger did not see the
       older's new way lock and evicted the entry just allocated, so the core
       could install a block with no directory entry.
     - critical
     - Way locks of every S5 allocation are ORed into the locked-way mask of
       younger lookups of the set, and ways written by the decision in S5 count
       as touched.
     - ``lookup_unit`` (a miss that must not evict the way just allocated),
       ``make model`` (pipeline model)
   * - D2
     - A full retry queue with an empty pipeline, or a park whose blocker had
       retired between the search and the park, hung the request.
     - critical
     - A retried lookup keeps its own entry. The park rechecks its wait
       condition and is ready at once when the blocker is gone.
     - ``tracker_unit`` (park after retirement at gaps 1 to 3, re-park with a
       full queue), ``lookup_unit`` (issue hold with a nearly full retry queue)
   * - D3
     - A forward that met a clean PutE left the requester without data.
     - critical
     - FwdAck carries ``data_sent``. When it is 0 the tracker sends ReadSend
       with the forward's grant.
     - ``tracker_unit`` (FwdAck with data_sent 0 and 1), ``top_random`` (cover
       point: forward without data)
   * - D4
     - Recovery BackInvs could overtake a grant in flight for a block of the
       region and leave an untracked owner.
     - critical
     - The recovery tracker locks the region at once and sends its BackInvs
       only after every older tracker on a block of the region has retired
       (doc/interface.rst, "Uncorrectable errors").
     - ``top_ecc_recovery`` (recovery beside a grant in flight, error on a
       locked entry), ``tracker_unit`` (hold behind older locks), ``make
       formal`` (``hold``)
   * - D5
     - A late duplicate CompAck matched the next use of a tracker, and an InvAck
       from a core never snooped cleared a region victim's block.
     - critical
     - Every grant carries the tracker's generation and CompAck echoes it. A
       region victim accepts acks only from its recorded owner.
     - ``tracker_unit`` (region victim acks only from the owner, generation
       screening), ``top_directed`` (stale-generation acks)
   * - D6
     - An uncorrectable key word lost the address of a region entry whose owner
       held dirty blocks.
     - critical
     - Each way holds two copies of the key codeword, and the readable copy
       names the entry for recovery.
     - ``top_ecc`` (two bits in key copy A, found through copy B),
       ``top_ecc_recovery`` (both copies lost, logged as uncontained)

Tracker credits at issue
------------------------

With no tracker reserved at S1, a lookup that found no free tracker parked and
was issued again about five cycles after the retirement that would have served
it. At an occupancy of 128 cycles four trackers were idle on average, and the
slice reached 0.468 requests per cycle against 0.50. Trackers are now credited
at S1 (doc/pipeline.rst, "Tracker credits"). The change was reviewed like the
plan before it was built, and every finding below is fixed in it or accepted
with its reason.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With two trackers free, a miss that needs a victim took one credit and a
       GetS hit the other. The miss then took the second free id for its
       eviction at S4, and the GetS allocated a 65th tracker over an active one.
     - critical
     - The eviction's tracker is a credit too. S4 takes it only when one stays
       free beyond the credits in flight and the most that S1 can take in the
       same cycle, and parks with WAIT_FREE otherwise.
     - ``lookup_unit`` (credit checks on every issue and allocation, random
       traffic with WAIT_FREE parks), the credit assertions of the lookup and
       tracker checkers
   * - C2
     - A WAIT_FREE entry woke on one retirement, new requests took the next
       credits before it reached S4, and it parked again. Under the storm load it
       could wait past 4,000 cycles.
     - critical
     - The entry issues with two credits (``rq_pair``) and only when both are
       free, and while it is the oldest ready entry S1 issues nothing else.
     - ``lookup_unit``, ``tracker_unit`` (``rq_pair`` checked against the
       model), ``top_storm``
   * - C3
     - Flush steps and recovery trackers took no credit, so the flush walk could
       allocate a 65th tracker, and a recovery found by a Put could take a credit
       that a younger GetS held.
     - critical
     - Any tracker claimed at S4 uses the rule of the eviction's second tracker
       (``lkp_credit_spare``). Recovery must park without writing when it finds
       no credit.
     - ``top_modes``, ``top_races16`` and the mode suites (flush steps claim
       their tracker by ``lkp_credit_spare``, checked by the lookup checker's
       credit assertions), ``lookup_unit`` (a recovery with no spare tracker
       parks without writing).
   * - C4
     - With the credit released at S4, a credit was counted twice in the S5
       cycle, and a later request found no free id at S5.
     - major
     - Credits stay counted until the lookup leaves S5, in the edge that takes
       its ids from the free pool. The S4 subtraction of the allocation in S5 is
       gone.
     - ``lookup_unit``, lookup checker (credits in flight never exceed the free
       trackers, allocations never exceed the lookup's credits)
   * - C5
     - A retirement counted only once its id was free left each tracker idle for
       a cycle per use, so the slice reached 0.985 requests per cycle at an
       occupancy of 64 cycles.
     - major
     - A tracker retires from flip-flop state, in the cycle after its last
       message was screened, and ``srch.retiring`` credits it at S1 in that
       cycle. The retirement falls two cycles after response in accepts the last
       message, and the specification gives that cycle. A pre-screen of the
       CompAck in the ingress would retire and credit one cycle earlier. It is
       not built.
     - ``lookup_unit`` (rates of exactly 1, 1/2 and 1/3 at occupancies of 64,
       128 and 192 cycles), ``tracker_unit`` (retirement cycle and
       ``srch.retiring`` checked against the model), ``top_throughput``
   * - C6
     - Occupancy was defined from allocation to retirement, and a credit taken at
       S1 is held four cycles longer, so the target could not be met near 64
       cycles.
     - major
     - Occupancy runs from issue into S1 to retirement, as the budget of the
       architecture states, and the interface specification defines its
       measurement.
     - ``top_throughput``
   * - C7
     - A Put behind a GetS held for a tracker waited for a retirement, up to
       about 200 cycles, against the first-flit budget.
     - major
     - None. Request in stays in arrival order. The first-flit bound applies to a
       request that meets no hold, and the interface specification states that a
       Put can wait behind a request held for a tracker.
     - ``lookup_unit`` (Puts behind a held GetS), ``top_perf``

The review also worked the following cases through the change and found that
they hold.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Case
     - Why it holds
     - Covered by
   * - Puts and acknowledgements behind a held GetS, with every tracker waiting
       on forwards
     - No deadlock. Acknowledgements, CompAcks and writebacks use response in,
       which has buffers of its own, and owners answer snoops from the writeback
       buffer without a PutAck.
     - ``lookup_unit`` (held GetS with a Put behind it), ``top_storm``
   * - A held GetS whose credit depends on a tracker
     - Every tracker finishes on response-in messages, LLC or response-out
       follow-ups and the pacer, never on request in.
     - ``top_storm``, ``top_throughput``
   * - Retry queue full with a GetS held
     - The hold on free entries stops new requests, and each retirement readies
       an entry that takes the credit first.
     - ``lookup_unit`` (issue hold with a full retry queue)
   * - A retried lookup and a new request offered for the last credit in one
       cycle
     - S1 issues one lookup, the retry entry first.
     - lookup checker (retry before new)
   * - Credit counted at the CompAck while a tracker finished by an InvAck
       retires first
     - One retirement per cycle. The second id is free a cycle later and still
       before the allocation of the lookup that took its credit.
     - ``tracker_unit``
   * - Park for a lock, an older retry entry, a victim collision or WAIT_SET
     - The credit leaves the count once, when the lookup leaves S5. Puts take
       none and return none.
     - ``lookup_unit``
   * - Arrival order for one block and one requester
     - New requests issue in order, and a request behind a parked one of its
       block parks behind it through the retry search.
     - ``lookup_unit``, ``top_random``
   * - Egress, write-slot and retry-entry holds
     - They count the lookups in flight with or without a credit and are
       unchanged.
     - ``lookup_unit``
   * - Lookup latency and first flit of a request that finds a credit
     - The credit test compares registered counts at S1 and adds no stage:
       5 cycles of lookup and 7 to the first flit.
     - ``top_perf``
   * - Drain before a mode change
     - Held requests complete as trackers retire, and none waits on the flush.
     - ``top_modes``

Code review of the first build
------------------------------

A review of the RTL and the measured figures of the first complete build found
the items below. The tracker-credit item is the change of the section above.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - At an occupancy of 128 cycles the slice reached 0.468 requests per cycle
       with four trackers idle, and the throughput test allowed a 5% margin.
     - major
     - Trackers credited at S1 (section above). The test measures to the
       specification's window and resolution with no other margin.
     - ``top_throughput`` (32, 60, 64, 96, 128 and 192 cycles, stride of four
       sets, one-bank stream), ``lookup_unit`` credit rates
   * - K2
     - The write buffer held a whole 16-way row per slot, 87,228 of the
       slice's 137,213 flip-flops.
     - major
     - One buffer shared by the four banks whose records hold only the written
       ways (doc/array.rst). The change of architecture was reviewed like the
       plan, see the next section.
     - ``make synth`` (flip-flops of bzd_dirarray), ``lookup_unit`` (full
       buffer, rewrites, youngest-record assertion), ``top_storm``
   * - K3
     - A fold was dropped when one of the two previous decisions to the set
       changed its victim or its target way, so the slice evicted where lazy
       merge folds.
     - major
     - Fold candidates are found at S3 on the entries patched with the decision
       in S5, and S4 drops one only when the next decision replaced or emptied
       its target.
     - ``lookup_unit`` (fold after a change at gaps 1 and 2), ``top_folds``,
       fold counts printed by ``top_random`` and ``top_storm``
   * - K4
     - A region victim accepted the owner's InvAck for a block whose paced
       BackInv had not left, so a hostile early ack released a block the owner
       held dirty and a later GetS read stale LLC data.
     - critical
     - Snoop out reports every BackInv it sends, and the screen accepts the
       owner's InvAck or WbData only for a block both pending and sent. Anything
       earlier is rejected (type 6).
     - ``tracker_unit`` (early InvAck and WbData), ``top_early_invack``, tracker
       checker assertions
   * - K5
     - An acknowledgement delayed past 256 reuses of its tracker could be
       accepted.
     - minor
     - The specification states that screening holds for acknowledgements
       accepted within 511 cycles of the snoop or grant (256 reuses of the
       shortest two-cycle reuse period, less one), as a requirement on the
       mesh and the cores.
     - The harness checks every acknowledgement of every top-level test against
       511 cycles and prints the longest.
   * - K6
     - The README gave storm figures that the make target no longer printed.
     - minor
     - Every figure is refreshed from the make target that measured it.
     - ``make test-top_storm``
   * - K7
     - The request and response framers were near copies.
     - minor
     - One framer module instantiated on both inputs.
     - ``top_registers`` (framing of response in), ``top_random``

Shared write buffer
-------------------

The per-bank write buffers of whole rows were replaced by one buffer of 10
records (16 since the change in "Deeper write buffer and port timing" below) of 4 lanes shared by the four banks, with a lane select at S2 in place
of the drain history, one free count for the issue hold, and one corrected way
written back per lookup (see the directory array notes, section "Write
buffer"). The change was reviewed from the documents alone, like the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Way 3 holds the region entry {b0} of core o with a corrected error. D
       extends it to {b0, b1}, and a lookup L of the same set issued one or two
       cycles later reads the old word and reports way 3 as corrected. If L
       wrote the macro value back, its record would replace D's entry and b1
       would become untracked. A fold target or an added sharer would be lost
       the same way.
     - critical
     - None needed in the logic. A corrected way that either bypassed decision
       writes loses its corrected flag at S3 or S4, so L does not write it
       back, and L's view of the way is D's entry. The rule is now stated in
       the lookup pipeline notes, and the commit checker asserts it.
     - ``lookup_unit`` (scrub behind an extension, a fold and an added sharer
       at gaps 1 and 2, with a read-back of the macros), commit checker
   * - W2
     - A hard fault in way 2 made it the lowest corrected way on every lookup,
       so a single flip in way 9 was never written back and could grow into an
       uncorrectable error.
     - major
     - The corrected way is chosen in turn, from a start that moves past the
       way chosen by every lookup that reports a correction. A set with n
       corrected ways has each of them written back within n such lookups,
       while no other set reports a correction in between.
     - ``lookup_unit`` (hard fault in way 2 and a flip in way 9, written back
       within two lookups)
   * - W3
     - The interface did not say that a lookup writes back only one corrected
       way, that CNT_CORR counts lookups, or when an error is counted again, so
       a reference model could not predict CNT_CORR.
     - minor
     - The interface specification now gives the counting and write-back rules,
       the exact count for spaced lookups and a range otherwise.
     - ``lookup_unit`` (corrected event counts per case and over the run)
   * - W4
     - E and D write one way of set s. E's record drains in the S2 cycle of a
       lookup L of s, in which D's record is captured. Selecting both lanes
       would OR two entries, and keeping the draining lane would lose D's
       write.
     - major
     - None needed in the logic. The capture drops the replaced lane from the
       select in the same cycle, so L reads D's entry only. The array notes
       now state the priority, and the buffer checker asserts it.
     - ``lookup_unit`` (E, D and L issued at t, t + 2 and t + 5, D undoing
       E's change so that L must miss), buffer checker
   * - W5
     - A GetS on a region bit that folds its victim writes three ways. With one
       corrected way and the invalidation of an uncorrectable way in the same
       set, the record would need five lanes.
     - minor
     - A lookup that recovers a lost body decides nothing else, and one that
       invalidates a lost key writes back no corrected way, so a record holds
       at most four ways (lookup pipeline notes, "Uncorrectable ways").
     - commit checker (a record fits four lanes), buffer checker
   * - W6
     - The hazard list, the ``arr.wb_free`` row and the description of the
       pipeline model still described per-bank buffers, merged records and a
       two-cycle history, and implied that a stream to one set runs at one
       lookup per cycle.
     - minor
     - The microarchitecture notes, the pipeline notes, the SECDED notes and
       the protocol model notes now describe the shared buffer. A sustained
       stream to one set uses one bank and follows the rule of the interface
       specification, section "Performance".
     - Document change only

Recovery of uncorrectable entries
---------------------------------

Recovery of lost bodies and the invalidation of lost keys were reviewed before
they were built, by a reviewer who read only the requirements, the
architecture, the earlier reviews and the specification and unit notes. The
findings and what was done with each are below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A PutS of another region starts a recovery of owner o's region entry
       for region R. A PutM of block b5 of R from o, issued two cycles later,
       is not marked by the recovery's lock, because the lock broadcast
       compared the slot-0 allocation with the recovering lookup's own block.
       It sees the way invalid and is answered as stale, so its data is lost.
       A GetS of b5 in its place gets E while o holds M.
     - critical
     - A recovery is broadcast from S5 like an eviction tracker, with the lost
       entry's tag, and S4 matches it through the key-only compare of the
       recovered way, so a younger lookup of any block of the recovered block
       or region parks on it.
     - ``lookup_unit`` (a PutM and a GetS one to four cycles behind a
       recovery)
   * - U2
     - Core c's PutM of b6 is decided and its PutAck is still in the mesh.
       Core d then takes b6 in M and stores. A recovery of the region reaches
       c before its PutAck, and c answers from its writeback buffer with the
       old data, which can reach the LLC after d's WbData.
     - critical
     - A recovery sends its first BackInv no sooner than 512 cycles after its
       decision, and a PutAck must reach its core within 511 cycles of the
       lookup that decided its Put (interface specification, "Obligations of
       a cache"). A writeback-buffer copy that has answered a forward, an Inv
       or a BackInv is clean from then on.
     - ``top_ecc_recovery`` (a PutM with its PutAck held across a recovery of
       its region), reference model (BackInv no sooner than 512 cycles)
   * - U3
     - An older decision D rewrites way 3, and a flip lands between D's read
       and a younger lookup L's read of the same set. L's view takes D's entry
       through the bypass but kept the uncorrectable flag of its read, so L
       invalidated the entry that D had just written.
     - major
     - A way that a bypassed decision writes loses its uncorrectable flag at
       S3 and S4, as a corrected way does.
     - ``lookup_unit`` (flip between two lookups of a set at gaps 1 and 2)
   * - U4
     - Under load above 64 cycles of occupancy, a Put that finds a lost body
       and no spare tracker parked and was ready again at once, met the same
       shortage and parked again for as long as the load lasted.
     - major
     - A lookup that finds no tracker for its recovery writes nothing and
       parks with ``WAIT_FREE``, so it returns with two credits and hands one
       to the recovery.
     - ``lookup_unit`` (no spare tracker)
   * - U5
     - A hard fault in both key copies returns after every invalidation. A
       lookup that invalidated the way and parked re-read the fault and parked
       again without end, and the flush walk never finished the set.
     - major
     - A lookup invalidates the lowest lost key and decides its own request
       beside it, with that way locked. A flush step treats a set as empty
       once every way that it could evict is invalid or holds a lost key.
     - ``lookup_unit`` (hard fault in both key copies), ``top_ecc_recovery``
   * - U6
     - The tracker checker and the formal lock proof forbade the lock overlaps
       that recovery makes by design (two block locks on one block, two
       recovery locks on one region, a region victim beside a recovery), and
       the proof harness placed a recovery in slot 1.
     - major
     - The tracker checker allows two locks of one grain on a block only for
       region victims of different owners, a recovery over older locks, or
       a recovery beside a region victim. The proof harness places a recovery
       in slot 0 alone, the lock property leaves recoveries out of block
       uniqueness and adds that no younger request locks a recovery's
       blocks, and a new proof shows that a recovery sends no BackInv while
       an older lock on its blocks is active.
     - ``make formal`` (``locks``, bounded at 13 cycles, and ``hold``, bounded
       at 10 cycles, each with a planted fault), tracker checker,
       ``tracker_unit``
   * - U7
     - The recovering request parked on the recovery tracker in the cycle
       that tracker was allocated. The park recheck saw it inactive, so the
       request re-issued at once and parked again.
     - minor
     - A park that names a tracker allocated in the same cycle waits for it.
       The lookup parks the recovering request on the recovery tracker when
       its block lies in the recovered block or region.
     - ``tracker_unit``, ``lookup_recover``

The reviewer also estimated the budgets with recovery. A recovery keeps one
tracker for about 600 to 1,500 cycles (its hold, 128 BackInv flits and the last
InvAck), writes two lanes of the write buffer, and adds up to 208 flits on
response in. A request that waits on one recovery completes well within the
storm bound of 4,000 cycles, and about ten overlapping recoveries would use
it up, which the specification does not bound. These estimates were not
measured.

Answers judged at arrival
-------------------------

A code review found that an InvAck, FwdAck, FwdData or WbData taken on
response in before its snoop left was accepted when the snoop left while the
answer waited in the response-in event queue behind the Write of earlier data.
The grant could then reach the requester while the real sharer still held the
block. The change that closes it marks such answers in the queue (interface
specification, "Snoops and acknowledgements", and the tracker notes, "Snoop
reports"). It was reviewed from the documents alone before it was built. The
findings and what was built for each are below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Tracker 5 sends its Inv to core 9 in cycle 10, and core 9 answers at
       once, so its InvAck is taken in cycle 11. Comparing the report, which
       arrives in cycle 11, with the entry written in that cycle would mark the
       earliest legal answer. Core 9 never answers again and the block stays
       locked.
     - critical
     - The registered report is compared only with the entries held at the
       start of its cycle, and every entry is written with its mark clear. In
       the RTL the framer delivers a message in the cycle that takes its last
       flit, the entry is written at the end of that cycle, and snoop out
       registers its report one cycle after the flit, so exactly the answers
       taken in or before the snoop's cycle are marked.
     - Ingress checker (mark against the cycles of take and report, in every
       top-level test), ``tracker_unit`` (answers marked after their report
       rejected, real answers accepted), ``top_early_invack``
   * - A2
     - Ingress does not know the tracker kind. Matching on the core alone marks
       a region victim's legal InvAck(2) when BackInv(3) leaves while it waits,
       and the region never unlocks. Matching on overlapping masks alone misses
       a hostile zero-mask InvAck to a block victim in EM.
     - critical
     - An entry is marked when tracker, generation and core match and the
       report's mask is zero, the answer names no block, or the two overlap.
       An InvAck names its echoed mask, a WbData the block of its address, and
       a FwdAck or FwdData no block whatever its mask field holds.
     - Ingress checker, ``tracker_unit`` (marked answers of a request, a
       forward, block victims in EM and S and a region victim, and marked
       copies of legal answers of every kind in the hostile random phase)
   * - A3
     - A block victim that had sent a BackInv accepted an InvAck with a zero
       mask, against the echo rule, so a hostile InvAck could release a block
       that the owner held dirty after its BackInv left.
     - major
     - The screen takes a zero mask from a block victim only when no BackInv
       was reported for it, and the block's bit only when one was. The
       specification now states the mask that each snoop's InvAck echoes.
     - ``tracker_unit`` (EM victim InvAck with a zero mask, S victim InvAck
       with the block's bit), tracker checker screening row
   * - A4
     - The head pops in the cycle in which a report matches the entry behind
       it. In a shifting queue the mark would land on the slot that the entry
       just left.
     - major
     - The event queue keeps fixed slots with read and write pointers, so the
       mark is written to the slot that its entry holds until it leaves. The
       mark is cleared at push and pop and reset with the queue.
     - Ingress checker (order, slot count, no mark on a free slot, and a cover
       point for a mark behind a leaving head)
   * - A5
     - A CompAck from a core that a stale report names would be marked, and
       its tracker would never retire.
     - minor
     - Only InvAck, FwdAck, FwdData and WbData are compared. A CompAck is never
       marked.
     - Ingress checker
   * - A6
     - The reject term after the tracker multiplexer would cost one gate on
       the path from the event queue through screening to the free count,
       which had +13.4 ps by the layout estimate.
     - major
     - The mark is a flip-flop of the head entry and turns its opcode into one
       that no tracker awaits before the opcode selects the screening result,
       so the path gains no gate after the multiplexer.
     - ``make synth``: the layout estimate meets 2.78 ns with +21.8 ps (the
       S4 loop), and none of its four latest register paths, the last at
       +50.9 ps, starts at the event queue. By ideal clocks, which the build
       does not hold to zero, the path from the queue through screening to the
       Write queue has -1.9 ps.
   * - A7
     - A rejected early WbData or FwdData must not queue a Write, and an
       acknowledgement behind it must not wait for a Write that never comes.
     - minor
     - A marked data message is refused like any other, its buffer is freed
       and no Write is queued. The hold counts only Writes of accepted data,
       as before.
     - Ingress checker (acknowledgements wait only for Writes of accepted
       data), ``tracker_unit``
   * - A8
     - The planned top-level test held the queue by means that do not hold it
       and checked rejection only, so the faults above would pass it.
     - major
     - ``held_answers`` in ``top_errors`` stops the LLC port so that answers
       taken before their snoop wait at response in behind a Write, releases
       it after the snoop has left, and expects the rejection, the counter,
       the log record and the interrupt bit through the registers, and the
       real answer accepted afterwards. It also holds a region owner's legal
       InvAck across another block's BackInv and expects it accepted.
       ``zero_mask_invack`` sends a zero-mask InvAck after a block victim's
       BackInv. Answers taken in exactly the cycle the snoop leaves, or the
       cycle after, are not placed at the top level, and no planted fault
       shifts the compare by one cycle.
     - ``top_errors`` (``held_answers``, ``zero_mask_invack``), ingress
       checker

Long random regression
----------------------

The random ECC test (``top_ecc_random``) was run on seeds 101 to 150 at its
default length. Two faults were found, and both are fixed.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Core o owns region R in a region entry. A GetS from core p demotes
       block b of R into a block entry S {o, p}. The region entry's body is
       then lost. The recovery sends every core a BackInv with every block of
       R, so o drops its S copy of b while the block entry still names o. An
       Upgrade from o for b, parked on the recovery, is then answered with
       GrantM without data, and o stores into stale data.
     - critical
     - A region recovery leaves out of its mask every block that another
       trusted entry of the set tracks (interface specification,
       "Uncorrectable errors"). The mask is built at S5 from the set as the
       recovering lookup saw it and is kept in the tracker's pending blocks,
       against which the InvAcks are screened. The lock still covers the
       region.
     - ``top_ecc_random`` (seeds 101, 103 and 105), lookup checker (the mask
       rebuilt block by block from the other entries' addresses),
       ``ecc_region_tracked`` in ``top_ecc_recovery`` (a block entry of the
       region, another owner's region entry, and one with lost keys)
   * - L2
     - The eviction checker's fold-candidate assertion failed on a lookup
       of a set holding an EM block entry with a lost body. S3 marks fold
       candidates on the ways as read, so the raw sharer vector of the lost
       way, which need not name one core, was marked. S4 never folds a lost
       way or into one, so the design was right and the checker read ways
       that the design does not use.
     - minor
     - The lookup passes the lost ways of S3 to the eviction unit
       (``pre_ue``), and the checker leaves them out of the fold-candidate
       assertion.
     - ``top_ecc_random`` (seed 102)

Slice's share of the screening bound
------------------------------------

The specification required every acknowledgement to be screened within 511
cycles of its snoop or grant and left the whole bound to the mesh and the
cores, while the slice itself could hold an answer at response in for as long
as the LLC bank stalled. ``held_answers`` in ``top_errors``, which stops the
LLC port on purpose, measured 167 cycles from an answer's last flit to its
screening and a run of 109 cycles with ``rsp_in_ready`` low. The slice's part
was worked out from the RTL and needed no change to it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - An answer waits in the four-entry response-in event queue behind three
       data messages, each of which waits for room in the two-entry Write
       queue. The LLC port sends those Writes round robin with decisions,
       follow-ups and a Flush, and nothing bounded how long the LLC bank
       holds ``llc_req_ready`` low. Neither the screening delay nor the
       stall of response in had a limit, so the mesh and the cores could not
       know their own share of the 511 cycles.
     - major
     - The LLC bank must take every command within 4 stall cycles, and the
       511 cycles are split into 384 for the mesh and the cores, 40 for a
       stall of the first flit, 4 for the further flits of a data message and
       80 for screening (interface specification, "Ports" and "Tracker id and
       generation"). With the bank at its bound each command takes at most 5
       cycles. An acknowledgement waits for at most 5 Writes (2 queued and 3
       from the data messages ahead of it), the first behind a Flush, a
       decision and a follow-up and each later one behind a decision and a
       follow-up. That makes 16 commands, the first offered in the cycle
       before the last flit, and the acknowledgement leaves the queue 2 cycles
       after the last Write, at most 80 cycles after the last flit. A full
       event queue refuses flits until its head leaves and for one cycle more.
       An acknowledgement at the head waits for at most 2 queued Writes, 7
       commands in all, which keeps the stall to 36 cycles. A data message at
       the head waits for one Write only, and no response buffer runs out
       while the event queue has room (8 buffers against at most 3 queued
       messages, 2 queued Writes and 2 being freed).
     - ``bzd_slice_mon.sv`` checks both figures for every answer and stall of
       every top-level test and excuses an excess only where the LLC bank
       broke its bound, which it reports. ``top_random`` (seeds 1 to 4),
       ``top_storm``, ``top_throughput`` and ``top_ecc_recovery`` measured at
       most 9 cycles to screening and a stall of 6, with the harness's random
       LLC bank, which held single commands up to 7 cycles.

Deeper write buffer and port timing
-----------------------------------

Conflict-free GetS traffic with LLC hits and sets drawn at random lost a cycle
of request in now and then (for example 10 cycles over a window of 11,776
requests at an occupancy of 30), against the pass line of one cycle per
window. Each lost cycle followed a run of lookups whose sets fell mostly in
one bank, whose write records could not drain while S1 read that bank, until
the issue hold stopped request in. The write buffer was deepened from 10 to 16
records with no other change to its rules. The layout's port timing was
changed at the same time from one 250 ps latency of the port clock, which was
earlier than every branch of the tree that it stood for, to the first and last
register clock arrival of each corner (see the timing notes, section
"Layout"). A planned change of the register block, decoding ``paddr`` in the
APB setup phase, was reviewed as well but not built, because the layout with
the corrected port timing had no failing path (the ``paddr`` path into an
event counter met by +348.24 ps at the slow corner). Both changes were reviewed from
the documents alone, like the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - At 16 records the free count runs from 0 to 16. A count of four bits
       would read an empty buffer as 0 at the end of the reset walk, and the
       issue hold would never let a lookup issue.
     - major
     - ``WB_CNT_W`` is ``$clog2(WB_DEPTH + 1)``, 5 bits.
     - the free-count assertion of ``bzd_dirarray_wbuf_chk`` in every test,
       ``make lint`` and ``make elab`` at every size
   * - D2
     - Figures written for 10 records: the error-injection rule named a free
       count of 10 for an empty buffer, the buffer's largest fill, the
       one-bank rate of the lookup testbench and the lane count.
     - minor
     - The directory array notes name ``WB_DEPTH`` in the injection rule and
       give the figures for 16 records (at most 14 buffered, 0.60 lookups per
       cycle in the testbench's one-bank stream). The harness injects after
       32 cycles without a decision to the set (48 in the random test). A
       record waits up to 29 cycles at 16 records while every lookup writes,
       which leaves 3 cycles. D11 gives the case in which it waits longer.
     - ``top_ecc``, ``top_ecc_random``, ``lookup_unit``
   * - D3
     - Holds remain at 16 records. A run of 16 lookups in one bank, with no
       other backlog, holds request in for a cycle, and a shorter run can
       after other runs have left records waiting.
     - minor
     - Accepted. The interface specification, section "Performance", gives
       the hold by the backlogs of the banks. Traffic that keeps more than
       half of its lookups in one bank loses far more than these cycles (D9
       below). The random-set streams lost no cycle in their windows.
     - ``top_throughput`` (random sets at occupancies of about 30 and 58,
       12,800 requests each)
   * - D4
     - A stream whose sets all fall in one bank runs at half a request per
       cycle at any depth, because a way bank is a single-port macro that
       takes one read or one write per cycle. The requirements ask for one
       request per cycle of any conflict-free traffic.
     - major
     - None in this design. The rate is stated in the interface
       specification and listed as a known issue. D9 extends the finding to
       every share above one half.
     - ``top_throughput_bank`` (known issue), ``top_throughput`` (half rate)
   * - D5
     - Setup-phase decode of APB: an access phase held through a reset would
       find its select reset and lose its write; a MODE refusal sampled at
       setup and the mode sequence started from the live state could
       disagree; a final select that saturates every counter would stop the
       event counters from wrapping.
     - major
     - Not built. The change was not needed for timing.
     - none
   * - D6
     - One source latency of the port clock serves every corner, so any
       single value leaves one corner's input hold, output setup or output
       hold 205 ps to 243 ps optimistic.
     - major
     - Port delays count from the clock arrival at a register clock pin of
       this tile, so each corner takes its own tree. The final report times
       each corner against the first and last pin of its own routed tree.
     - ``make pnr``
   * - D7
     - The model takes the clock to reach the roots of two tiles' trees at
       the same time. Skew between them comes straight off input setup and
       output hold, or off input hold and output setup.
     - minor
     - Not modelled. No skew between tiles is specified. Listed in the timing
       notes and the README.
     - none
   * - D8
     - Found by a test of APB sequencing, not by the review. The register
       block sampled its read data and response in the setup phase and reset
       them. A transfer whose setup phase fell in reset, or whose access phase
       waited through it, read 0, missed PSLVERR at an unmapped offset, and
       let a MODE write through during the reset walk, which the mode checker
       stopped.
     - major
     - The read data and response are sampled in every cycle in which no
       access completes, reset cycles included, with each register's reset
       value in reset, and take no reset. The interface specification,
       section "Reset", states the outcome.
     - ``top_apb_reset`` (failed before the fix), ``top_apb``

Bank share of conflict-free traffic
-----------------------------------

This part covers conflict-free traffic that loads one array bank more than the
others. It leaves the RTL unchanged. The interface specification, section
"Performance", states the write-buffer hold and the rate.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D9
     - A stream with two thirds of its lookups in bank 0 (runs of two in bank
       0, each followed by one lookup in bank 1, 2 or 3 in turn) runs at 0.75
       requests per cycle. Every share above one half misses the
       requirement's one request per cycle, and so does traffic with half of
       its lookups in one bank when that bank leads the others by more than
       11 lookups over a stretch.
     - major
     - None within the architecture. A way bank is a single-port macro, every
       lookup reads its bank at S1 and writes it later through the shared
       write buffer, and reads come first. At one lookup per cycle a one-bank
       stream reads its bank in every cycle, so the bank is never written.
       Draining several records of a bank in one cycle, one per way macro,
       together with a choice of invalid way spread over the ways, was
       analysed and not built. It breaks the architecture's rule that a miss
       allocates the first invalid way, it needs a write row of its own for
       every way macro of a bank, it still leaves a one-bank stream below one
       request per cycle, and it does not help a stream whose writes fall in
       one way of the busy bank. The interface specification states the rate
       of such traffic, and the README lists it as a known issue.
     - ``top_throughput`` (half and two thirds of the lookups in bank 0, and
       the one-bank stream), ``top_throughput_bank`` (two thirds, three
       quarters, eight ninths, alternating runs of 20 and all of the lookups
       in bank 0 against the requirement, known issue)
   * - D10
     - A bound on the length of a run in one bank does not describe the
       hold. A run of 15 lookups in bank 0 amid round-robin traffic is held
       for two cycles, and traffic with half of its lookups in bank 0, in
       alternating runs of 20 in bank 0 and 20 in the other banks, runs at
       0.8894 requests per cycle.
     - minor
     - Documents only. The interface specification gives the hold by the
       backlogs of the banks and the lead of 11 lookups below which S1 is
       never held.
     - ``top_throughput_hold``
   * - D11
     - The harness flips bits of a set after 32 cycles without a decision to
       it (48 in the random test), on the assumption that every record of the
       set has left the write buffer. That holds only while every lookup
       writes. Lookups that write nothing (parked and re-parked lookups, and
       Puts or hits that change nothing) read their bank without taking a
       write slot, so a run of them stops the bank's drain for as long as it
       lasts.
     - minor
     - None. Listed in the README known issues. A record still buffered at
       the injection would overwrite the flip. The lost body and key counts
       of ``top_ecc_random`` would then fail, but its single-bit flips are
       checked only through a nonzero ``CNT_CORR``, so such a loss could pass
       unseen.
     - none
