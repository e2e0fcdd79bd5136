Brazos-DIR microarchitecture
============================

The slice is built from seven units that talk through the interfaces in
``rtl/if``. ``bzd_top`` has the flat ports of the interface specification and
only wiring. Sizes, opcodes, flit fields, entry formats and the address-map
functions live in ``bzd_pkg``.

.. code-block:: text

                request in           response in
                    |                     |
               +----v---------------------v----+
               |          bzd_ingress          |--- Error ---------------+
               +----+--------------+-----------+                         |
                    | requests     | acks, data                          |
               +----v--------+  +--v-----------+  follow-ups   +---------v------+
               | bzd_lookup  |<>| bzd_tracker  |-------------->|  bzd_protocol  |--> snoop out
               |  S1 .. S5   |  | 64 trackers  |               | decision table |--> response out
               +-+-----+---+-+  | retry queue  |               | egress queues  |<-> LLC port
                 |     |   |    +--------------+               +--^-------^-----+
     +-----------v-+ +-v---v-------+   S5 decisions -------------+       |
     | bzd_dirarray| |  bzd_evict  |---- paced BackInv ------------------+
     | 16 ways     | | victim/fold |
     +-------------+ +-------------+          bzd_csr: APB, mode, counters, log

Unit ports
----------

Every unit has ``clk`` and ``rst_n``. The remaining ports are listed below,
in the order used by ``bzd_top``.

============= ======================================================================
Unit          Ports
============= ======================================================================
bzd_ingress   home_id, req_in_valid/ready/head/tail/flit, rsp_in_valid/ready/head/
              tail/flit, ctl (bzd_ctl_if.user), req (bzd_req_if.ingress),
              ack (bzd_ack_if.ingress), sent (bzd_sent_if.ingress),
              buf_if (bzd_buf_if.ingress), err (bzd_msg_if.source),
              ev (bzd_event_if.source)
bzd_dirarray  ctl (bzd_ctl_if.array), arr (bzd_array_if.array),
              ev (bzd_event_if.source)
bzd_lookup    home_id, ctl (bzd_ctl_if.user), req (bzd_req_if.lookup),
              arr (bzd_array_if.lookup), srch (bzd_search_if.lookup),
              vic (bzd_victim_if.lookup), dec (bzd_decide_if.lookup),
              egr (bzd_egress_if.lookup), ev (bzd_event_if.source)
bzd_tracker   ctl (bzd_ctl_if.tracker), srch (bzd_search_if.tracker),
              ack (bzd_ack_if.tracker), fol (bzd_follow_if.tracker),
              sent (bzd_sent_if.tracker), ev (bzd_event_if.source)
bzd_protocol  parameters SNP_CREDITS, RSP_CREDITS; home_id, dec
              (bzd_decide_if.protocol), egr (bzd_egress_if.protocol),
              fol (bzd_follow_if.protocol), sent (bzd_sent_if.protocol),
              pace (bzd_msg_if.sink), err (bzd_msg_if.sink),
              buf_if (bzd_buf_if.protocol),
              snp_out_valid/head/tail/flit/credit, rsp_out_valid/head/tail/flit/
              credit, llc_req_valid/ready/op/addr/core/txn/grant/tracker/gen/data,
              llc_rsp_valid/ready/op/addr, ev (bzd_event_if.source)
bzd_evict     ctl (bzd_ctl_if.user), vic (bzd_victim_if.evict),
              pace (bzd_msg_if.source), ev (bzd_event_if.source)
bzd_csr       apb (bzd_apb_if.completer), ctl (bzd_ctl_if.csr), ev_ingress,
              ev_array, ev_lookup, ev_tracker, ev_protocol, ev_evict
              (bzd_event_if.csr), irq
============= ======================================================================

A unit drives every output of its modport, with zero where it has nothing to
say (for example ``ev`` fields it never counts).

Pipeline timing
---------------

A lookup issued in cycle ``t`` is in S1 in ``t``, S2 in ``t+1``, S3 in ``t+2``,
S4 in ``t+3`` and S5 in ``t+4``. Every interface below states the stage in which
its signals are valid.

================== ======= =============================================================
Interface          Stage   Contract
================== ======= =============================================================
req                S1      The lookup raises ``ready`` in the cycle it issues the request.
arr.rd_*           S1      Set, compare key and requester of the lookup being issued.
arr.s3_*           S3      Per-way entries after correction and after patching with every
                           write record captured up to the end of the S2 cycle, plus the
                           per-way compare results for the key given at S1: ``blk_hit``
                           (block format, full tag equal), ``reg_match`` (region format,
                           upper field equal), ``reg_bit`` (reg_match and the presence
                           bit of the block set), ``reg_own`` (reg_match and owner equal
                           to the requester). ``s3_plru`` is the set's pseudo-LRU state.
arr.wr_*           S5      The decision's write record (set, ways, full new entries),
                           captured at the end of the cycle. ``plru_wr_*`` likewise.
arr.wb_free        live    Free write-buffer slots at the start of the cycle. The slots
                           are shared by the four banks, so every bank reports the same
                           count.
arr.log_*          S4      The key of the way that the array's ECC record names
                           (``log_key_lost``, ``log_region``, ``log_tag``), and the
                           address field that the lookup returns for it (``log_addr``).
srch.srch_*        S1      Block address, set, and the retry entry of a retried lookup.
srch results       S3      Locks and older retry entries as of the S2 cycle, so including
                           every allocation and park captured by the end of the S1 cycle.
srch.free_count,   live    Free trackers and the ids (and next generations) that an
alloc_tid/gen              allocation in this cycle receives, slot 0 then slot 1.
srch.retiring      live    A tracker retires in this cycle. Its id is free from the next.
srch.rq_pair       S1      The oldest ready retry entry waited for free trackers.
srch.alloc_*       S5      Up to two allocations, captured at the end of the cycle. Slot 0
                           is the request tracker, slot 1 the eviction tracker. Slot 1 is
                           used only together with slot 0.
srch.park_*        S5      Park into the retry queue. A retried lookup re-parks into its
                           own entry (``park_rq_valid``). The tracker unit rechecks the
                           wait condition at the park and marks the entry ready at once
                           when the named tracker has retired, changed generation or is
                           retiring in that cycle, when no tracker of the named set is
                           active, or when the condition is WAIT_NONE.
srch.done_*        S5      A retried lookup was decided, its entry is freed.
srch.rq_*          S1      The oldest ready entry. ``rq_ready`` when S1 issues it.
vic.pre_*          S3      Fold candidates of each way, from the S3 entries patched with
                           the decision in S5.
vic.ch_*           S4      Way choice for a decision that needs a new entry. ``ch_evict``
                           is high for any valid victim, so a fold is
                           ``ch_evict && ch_fold`` and an eviction ``ch_evict && !ch_fold``.
vic.bl_*           S5      Eviction payload built from the victim entry and its address
                           and recovery mask from the lookup. ``bl_commit``
                           captures a region victim into the BackInv pacer.
dec                S4      Combinational decision table.
egr                S5      Messages and LLC command of the decision, captured at the end
                           of the cycle. Free counts are live.
================== ======= =============================================================

Hazards
-------

The five rules of the architecture are implemented as follows.

1. Write-buffer patch. The array keeps one write buffer of 16 records for all
   four banks. A record holds the written ways of one decision in up to four
   lanes, and a capture drops any older lane of the same set and way, so each
   way is buffered once. In the lookup's S2 cycle the array selects the lanes of
   its set, including a lane that drains in that cycle unless a capture of the
   same cycle replaces it. At S3 each selected lane replaces its way. Records
   that drained earlier are already in the word that S1 read, because a read
   blocks its bank's drain in the same cycle.
2. Decision bypass. The lookup keeps the full entries written by the decision
   in S5 and by the decision that left S5 in the previous cycle. At S4 a lookup
   to the same set takes those entries for the ways they wrote and recomputes
   the compare results of those ways. A corrected way that either decision
   wrote is not written back by the younger lookup. The S4 loop covers
   back-to-back lookups to one set. A sustained stream to one set still uses
   one array bank, so its rate follows the bank rule of the interface
   specification, section "Performance". Fold candidates are found at S3 on
   the entries patched with the older of the two decisions. At S4 a candidate
   is dropped only when the younger decision replaced or emptied its target.
3. Lock broadcast. Every allocation and park at S5 is compared with the
   lookups in S2 to S4 (block equal, or region equal for region locks and for
   parks). A match marks the younger lookup as a conflict that waits on the new
   tracker, or on the same condition as the new park. Way locks of an
   allocation are ORed into the locked-way mask of younger lookups of the same
   set, so a way just allocated by an older decision is never chosen as a
   victim by a younger one. A park broadcast holds back only new requests. A
   retried lookup instead finds an older entry of its block or region through
   the retry-queue search, which reports entries that are in the pipeline as
   well as waiting ones, so older entries are never overtaken.
4. Victim collision. A lookup whose block or region equals one that an older
   decision in S5 evicts, folds or demotes waits in the retry queue (on the
   eviction tracker, or ready at once for a fold).
5. Issue hold. S1 issues nothing during the reset walk, and nothing when free
   retry entries (for a new request), free egress decision slots (two snoop
   slots per lookup) or free slots of the shared write buffer are fewer than
   the lookups in S2 to S5 plus the one being issued. While the oldest waiting entry waits
   for free trackers, no new request issues. Trackers are credited at S1: a
   GetS, GetM or Upgrade issues only while a tracker is free beyond the credits
   of the lookups in S2 to S5, counting the tracker that retires in the same
   cycle, and a retry entry that waited for free trackers needs two. At S4 only
   the eviction's second tracker is checked, and a shortage parks the lookup
   with WAIT_FREE. The pipeline notes give the rule in full.

Egress order
------------

Each outbound port has a decision queue filled at S5 and side queues for
tracker follow-ups, paced BackInvs and ingress Errors, served round-robin. Two
queues can hold commands for one block only where causality orders them
already. A follow-up ReadSend for a block is sent after the acknowledgements of
snoops to cores that received their data through an earlier ReadSend, which
left the decision queue after every earlier Write of that block. WbData and
FwdData Writes are sent before the acknowledgement that follows them is passed
to the tracker, so a tracker never retires with its Write still queued. Only
data that the tracker accepted queues a Write, and only those Writes hold the
acknowledgements behind them.

Decision trace
--------------

``bzd_lookup`` drives an internal signal ``trace`` of type ``bzd_trace_t`` for
testbench monitors, bound to the module. In every cycle with ``trace.valid`` a
lookup is in S5 and the fields describe its outcome: whether it parked, whether
it came from the retry queue, the request, its set and classification, a stale
or demotion outcome, and the entry it evicted or folded (``victim_addr`` is the
block, or the first block of a region victim, ``victim_mask`` the present
blocks of a region victim within its 16-block group, ``victim_owner`` the owner
of an EM block or region victim). ``evict`` is set for an eviction and ``fold`` for a fold, never both.
``hit`` is the classification of the requested block itself, so a same-owner
extension reports HIT_NONE. The trace does not feed the design.

Build sizes
-----------

The shipped slice has the sizes of the interface specification. Four
preprocessor macros, read by ``bzd_pkg``, select a smaller build for the formal
proofs and for layout trials. When none is defined the package keeps the full
size, and every other width in the package is derived from these four.

================== ============== ========= ===================================
Macro              Constant       Full size Allowed values
================== ============== ========= ===================================
BZD_NUM_CORES      NUM_CORES      128       power of two, 2 to 128
BZD_NUM_TRACKERS   NUM_TRACKERS   64        power of two, 8 to 64
BZD_NUM_SETS       NUM_SETS       1,024     power of two, 32 or more
BZD_RETRY_DEPTH    RETRY_DEPTH    32        power of two, 4 or more
================== ============== ========= ===================================

``bzd_top`` stops elaboration on any other value. The floors on trackers and
retry entries keep the counters of free trackers and free retry entries wide
enough for the credit counts of the lookups in flight, which reach 8. The derived constants are
listed below (log2 is ``$clog2``).

================= ============================================== =========
Constant          Rule                                           Full size
================= ============================================== =========
CORE_W, HOME_W    log2(NUM_CORES)                                7
SET_W             log2(NUM_SETS)                                 10
ROWS_PER_BANK     NUM_SETS / 4                                   256
ROW_W             SET_W - 2                                      8
TAG_W             42 - HOME_W - SET_W                            25
TRK_W             log2(NUM_TRACKERS)                             6
TRK_CNT_W         log2(NUM_TRACKERS + 1)                         7
RQ_W              log2(RETRY_DEPTH)                              5
RQ_CNT_W          log2(RETRY_DEPTH + 1)                          6
PENDING_W         log2(max(NUM_CORES, 16) + 1)                   8
BODY_VEC_W        max(NUM_CORES, 16 + CORE_W)                    128
KEY_CODE_W        TAG_W + 2, plus its SECDED check bits          34
BODY_CODE_W       BODY_VEC_W + 1, plus its SECDED check bits     138
================= ============================================== =========

The home field is as wide as a core id because every tile holds one slice.
The body vector holds either a block's sharers in its low NUM_CORES bits or a
region's 16 presence bits above its owner id, so it is never narrower than
16 + CORE_W. The bits of a block body above NUM_CORES are zero. The hashed
home and set are XOR folds of the upper field in chunks of HOME_W and SET_W
bits, which at full size are the folds of the interface specification, and
the bank of a set is the same fold of the set index in 2-bit chunks.

At a reduced size the reset walk lasts NUM_SETS / 4 cycles, and the throughput
figure of the interface specification is min(1, NUM_TRACKERS / occupancy).

The named sizes are listed in ``rtl/sizes.mk``. ``SIZE`` selects one for
synthesis and the proofs (for example ``make synth SIZE=layout``). ``make lint``
and ``make elab`` check every named size, or only the one that you give.

====== ===== ======== ===== ============= ====================================
Size   Cores Trackers Sets  Retry entries Use
====== ===== ======== ===== ============= ====================================
full   128   64       1,024 32            shipped design, tests and ``synth``
proof  8     8        64    4             formal proofs
layout 16    8        128   8             layout trials
====== ===== ======== ===== ============= ====================================

What stays fixed
~~~~~~~~~~~~~~~~

The mesh flit format is the same at every size. Core and home ids are
zero-extended into the 8-bit node fields and tracker ids into the 6-bit
tracker field. A reduced build rejects a source of NUM_CORES or more as out of
range (log type 5), as the full size does for a source above 127, and drops an
answer on response in whose tracker field is NUM_TRACKERS or more as an
acknowledgement not expected (log type 6). The PARAMS register reports the
build's own sizes. The ``home_id`` port is HOME_W bits wide and
``llc_req_tracker`` is TRK_W bits wide.

Ways (16), banks (4), the 16-block group, the region sizes, the buffer pools,
the egress queues and the write buffer keep their full sizes. Every way bank
stores the 256-bit way word, padded with zeros above the body codeword, so a
bank maps to one 256x256 RAM macro as long as it holds more than 4,096 bits.
A build that goes to layout must therefore keep NUM_SETS at 128 or more. The
proof size, at 64 sets, has flip-flop banks. The pseudo-LRU array maps to its
two register-file macros at 1,024 sets only.

Lint and elab run at every named size. The tests, the reference model and
synthesis figures in the README are for the full size only.
