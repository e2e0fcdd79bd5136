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
     - Not built yet: recovery is listed as a known issue.
   * - R8
     - A 5-flit Write on the LLC port delayed a ReadSend to 11 cycles.
     - major
     - The LLC port carries a whole block per beat.
     - ``top_perf`` (first LLC command beside writebacks)
   * - R9
     - Reserving two trackers per in-flight lookup cut the occupancy for one
       request per cycle to about 54 cycles.
     - major
     - No reservation at S1. A lookup without a tracker parks and wakes on the
       next retirement.
     - ``top_throughput`` occupancy sweep. It misses the target today and is listed
       as a known issue.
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
     - Not built yet: ``top_modes`` is a known issue.
   * - R12
     - A reset of the slice alone desynchronized credits and decoded a PutM tail
       as a header.
     - major
     - Head and tail markers, drop until a head, credits reset with the link
       partners.
     - ``tracker_unit`` and ``lookup_unit`` reset in mid-traffic. Top-level reset
       tests are not built yet.
   * - R13
     - The drain passed while a paced region eviction still had writebacks in
       flight.
     - major
     - Flush only when every tracker is idle and every Write has its WriteDone.
     - Not built yet (drain).
   * - R14
     - A mode write in the first cycle after reset started a flush over
       unwritten sets.
     - minor
     - Nothing issues during the reset walk, and a mode write during it is
       refused.
     - The refusal is built in the register block. The top-level test is not
       built yet.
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
     - Not built yet: recovery is a known issue. The rule is in the
       specification and the case is in the test plan.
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
     - The second copy is built and read (doc/array.rst). Recovery and its
       top-level test are not built yet.
