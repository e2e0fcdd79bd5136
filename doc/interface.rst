Brazos-DIR interface specification
==================================

Brazos-DIR is the home directory slice of one tile in a 128-tile processor. It
tracks every block of its home that a private L2 cache holds, decides each
coherence transaction, sends the snoops and grants, and commands the tile's LLC
bank, which moves the data. Each directory entry holds either one block with a
128-bit sharer vector or one private region of up to 16 blocks with an owner and
a presence bitmap. The organization follows the cost-effective dual-grain
directory of "Analysis and Implementation Alternatives of Multi-grain Coherence
Directories" (sections 3.3, 5 and 6).

This document specifies what you see at the ports and registers. It is written
so that you can build a reference model and a testbench from it alone.

Sizes
-----

============================== ==========================================
Item                           Value
============================== ==========================================
Cores (requesters)             128, ids 0 to 127
Physical address               48 bits, 64-byte blocks, 42-bit block address
Directory                      16,384 entries, 16 ways of 1,024 sets
Region size                    1, 2, 4, 8 or 16 blocks (run-time mode)
Trackers                       64
Retry queue                    32 entries
Flit                           128 bits
Message                        1 flit, or 5 flits (header and 64 data bytes)
Snoop-out and response-out     credits, 8 each after reset (parameters
credits                        ``SNP_CREDITS`` and ``RSP_CREDITS``)
============================== ==========================================

These are the sizes of the shipped slice, and every figure in this document is
given for them. A reduced build for proofs and layout trials keeps the flit
format, and the microarchitecture document (section "Build sizes") says which
widths and limits follow its sizes.

Ports
-----

All ports are synchronous to ``clk``. ``rst_n`` is a synchronous, active-low
reset.

================== ===== ======= ==================================================
Port               Dir   Width   Description
================== ===== ======= ==================================================
clk                in    1       Clock, 360 MHz target
rst_n              in    1       Synchronous reset, active low
home_id            in    7       This slice's tile id, static while out of reset
req_in_valid       in    1       Request-in flit valid
req_in_ready       out   1       Request-in flit accepted when both are high
req_in_head        in    1       First flit of a message
req_in_tail        in    1       Last flit of a message
req_in_flit        in    128     Flit
rsp_in_valid       in    1       Response-in flit valid
rsp_in_ready       out   1       Response-in flit accepted when both are high
rsp_in_head        in    1       First flit of a message
rsp_in_tail        in    1       Last flit of a message
rsp_in_flit        in    128     Flit
snp_out_valid      out   1       Snoop-out flit, sent in this cycle
snp_out_head       out   1       First flit (always 1, snoops are one flit)
snp_out_tail       out   1       Last flit (always 1)
snp_out_flit       out   128     Flit
snp_out_credit     in    1       One credit returned by the mesh
rsp_out_valid      out   1       Response-out flit, sent in this cycle
rsp_out_head       out   1       First flit (always 1)
rsp_out_tail       out   1       Last flit (always 1)
rsp_out_flit       out   128     Flit
rsp_out_credit     in    1       One credit returned by the mesh
llc_req_valid      out   1       LLC command valid
llc_req_ready      in    1       LLC command accepted when both are high
llc_req_op         out   2       1 ReadSend, 2 Write, 3 Flush
llc_req_addr       out   42      Block address
llc_req_core       out   7       ReadSend: requester that receives the data
llc_req_txn        out   8       ReadSend: requester's transaction id
llc_req_grant      out   2       ReadSend: 1 S, 2 E, 3 M
llc_req_tracker    out   6       ReadSend: home tracker id
llc_req_gen        out   8       ReadSend: that tracker's generation
llc_req_data       out   512     Write: the block, byte 0 in bits 7:0
llc_rsp_valid      in    1       LLC response valid
llc_rsp_ready      out   1       LLC response accepted when both are high
llc_rsp_op         in    2       1 WriteDone, 2 FlushDone
llc_rsp_addr       in    42      WriteDone: block address of the Write
psel ... pslverr   -     -       APB4 completer, 12-bit address, 32-bit data
irq                out   1       Level interrupt, see the IRQ registers
================== ===== ======= ==================================================

Valid/ready ports transfer a flit or command in every cycle in which both valid
and ready are high at the rising edge. A sender holds valid and the payload
until the transfer. The slice never lowers ``llc_req_valid`` before the transfer
and never changes its payload while it waits.

On the credit ports the slice sends a flit only while it holds a credit. Each
sent flit takes one credit and each cycle with the credit input high returns
one. The counters start at ``SNP_CREDITS`` and ``RSP_CREDITS`` when reset ends.
The mesh and the LLC bank must accept every response the slice sends them
(snoop out and response out never stall beyond the credits, and
``llc_rsp_ready`` is held high by the slice outside reset).

The LLC bank must accept every command no later than 4 cycles after the cycle
in which the slice first offers it, so ``llc_req_ready`` is low for at most 4
cycles in a row while ``llc_req_valid`` is high. The slice's share of the
acknowledgement delay bound (see "Tracker id and generation") holds only while
the bank keeps this bound.

Flits
-----

A message is one header flit, followed by four data flits for PutM, FwdData,
WbData and Data. ``head`` marks the header and ``tail`` the last flit. Data
flit ``n`` (1 to 4) carries bytes ``16(n-1)`` to ``16n-1`` of the block, byte 0
in bits 7:0.

Header flit fields (bit 0 is the least significant bit of the flit):

========== ======== ====================================================
Field      Bits     Meaning
========== ======== ====================================================
opcode     4:0      Message type, see below
src        12:5     Sending node (core id 0 to 127, or the home id)
dst        20:13    Receiving node
requester  28:21    Core that gets the data (forwards), else the requester
txn        36:29    Requester's transaction id, copied into its grant
tracker    42:37    Home tracker id
gen        50:43    Home tracker generation
addr       92:51    Block address (physical address bits 47:6)
grant      94:93    0 none, 1 S, 2 E, 3 M
mask       110:95   BackInv block mask
data_sent  111      FwdAck: the owner sent the block to the requester
err_code   115:112  Error: 1 reserved opcode, 2 wrong class, 3 wrong home,
                    4 malformed
reserved   127:116  Sent as zero, ignored on receipt
========== ======== ====================================================

Fields that a message does not use are sent as zero and ignored on receipt.

Messages
--------

======= ========= ============= ==========================================================
Opcode  Name      Channel       Fields used
======= ========= ============= ==========================================================
1       GetS      request in    src, txn, addr
2       GetM      request in    src, txn, addr
3       Upgrade   request in    src, txn, addr
4       PutS      request in    src, txn, addr
5       PutE      request in    src, txn, addr
6       PutM      request in    src, txn, addr, 4 data flits
8       Inv       snoop out     dst, tracker, gen, addr
9       FwdGetS   snoop out     dst, requester, txn, tracker, gen, addr
10      FwdGetM   snoop out     dst, requester, txn, tracker, gen, addr
11      BackInv   snoop out     dst, tracker, gen, addr, mask
16      InvAck    response in   src, tracker, gen, addr, mask (echoed)
17      FwdAck    response in   src, tracker, gen, addr, data_sent
18      FwdData   response in   src, tracker, gen, addr, 4 data flits
19      WbData    response in   src, tracker, gen, addr, 4 data flits
20      CompAck   response in   src, tracker, gen, addr
24      GrantM    response out  dst, txn, tracker, gen, addr, grant (M)
25      PutAck    response out  dst, txn, addr
26      Error     response out  dst, txn, addr, err_code
28      Data      core to core  dst, txn, tracker, gen, addr, grant, 4 data flits
======= ========= ============= ==========================================================

Every other opcode is reserved. Opcodes 1 to 6 form the request class, 8 to 11
the snoop class, 16 to 20 the response-in class, 24 to 26 the response-out class
and 28 the data class. Data never passes through the slice: the LLC bank sends
it for a ReadSend, and a forwarding owner sends it for FwdGetS and FwdGetM.

Outbound messages carry ``src`` equal to ``home_id`` and ``dst`` equal to the
target core. ``requester`` in FwdGetS and FwdGetM names the core that receives
the Data.

In a BackInv, ``addr`` is a block address, and ``mask`` bit ``i`` selects block
``(addr & ~15) + i`` of the 16-block group that contains ``addr``. For a
region, ``addr`` is the region's first block. The acknowledgement echoes
``addr`` and ``mask`` unchanged. Inv, FwdGetS and FwdGetM name one block and
carry a zero mask.

Address map
-----------

With a region of ``2^k`` blocks (``k`` from 0 to 4), the block address splits
into the fields below, counted from bit 0 of the block address.

===================== ========= ==========================================
Field                 Width     Bits
===================== ========= ==========================================
region block index    k         k-1:0
home                  7         k+6:k
set                   10        k+16:k+7
upper                 25 - k    41:k+17
===================== ========= ==========================================

In plain mode the slice whose ``home_id`` equals the home field is the home of
the block. In hashed mode the home and set are the raw fields XORed with fixed
folds of the upper field ``u`` (taken as a 25-bit value, zero-extended):

* home = raw home XOR (u[6:0] ^ u[13:7] ^ u[20:14] ^ u[24:21])
* set = raw set XOR (u[9:0] ^ u[19:10] ^ u[24:20])

The region block index never enters a fold, so every block of a region has the
same home and set. The cache models route requests with the same function.

Directory state
---------------

For each block of its home, the slice records one of the following. The
record is the visible state that the reference model keeps.

============== ===============================================================
State          Meaning
============== ===============================================================
I              No core is tracked.
S {cores}      A block entry with one or more sharers. Each may hold the block
               in S.
EM {o}         A block entry with one owner, which may hold the block in E or
               M and is the only core that may hold it.
R {o}          The block's bit in core o's region entry. Core o may hold it in
               E or M and no other core holds it. The directory treats it
               exactly as EM {o}.
============== ===============================================================

A block is tracked by at most one entry. Each (region, owner) pair has at most
one region entry in the set, and several owners may each have a region entry
for the same region. Region entries exist only for region sizes above 1.

Requests
--------

A request is decided when its lookup passes the pipeline. The directory state
changes at that moment. The table lists the outcome for a request from core
``r`` for block ``b``. "Private" means: set ``b``'s bit in ``r``'s region entry
for this region if one exists in the set (same-owner extension), otherwise a
new entry, which is a region entry {owner r, presence b} for region sizes above
1 and a block entry EM {r} in plain sparse mode.

======== ============== ================================================== ==================
Request  State found    Outcome                                            New state
======== ============== ================================================== ==================
GetS     I              ReadSend E to r                                    private to r
GetS     S              ReadSend S to r                                    S + {r}
GetS     EM {o}, o≠r    FwdGetS to o                                       S {o, r}
GetS     R {o}, o≠r     FwdGetS to o, demotion (o's region bit cleared)    S {o, r}
GetS     EM/R {r}       ReadSend E to r, counted stale                     unchanged
GetM     I              ReadSend M to r                                    private to r
GetM     S              Inv to every sharer but r, then ReadSend M to r    EM {r}
GetM     EM/R {o}, o≠r  FwdGetM to o                                       private to r
GetM     EM/R {r}       ReadSend M to r, counted stale                     unchanged
Upgrade  S, r a sharer  Inv to every sharer but r, then GrantM to r        EM {r}
Upgrade  otherwise      served as GetM and counted stale                   as GetM
PutS     S, r a sharer  PutAck                                             S - {r} (I if empty)
PutE     EM/R {r}       PutAck                                             I
PutM     EM/R {r}       Write of the data to the LLC, then PutAck          I
PutS/E/M otherwise      PutAck, data dropped, counted stale                unchanged
======== ============== ================================================== ==================

Notes on the table:

* When GetM or Upgrade finds no other sharer, the ReadSend M or GrantM is sent
  at once.
* GetM on EM {o} with no region entry of ``r`` reuses the way of o's entry for
  r's new entry. GetM and GetS on R {o} clear o's bit, and a region entry whose
  last bit is cleared becomes invalid.
* A Put that does not match the record changes nothing, because the slice
  cannot tell a legal crossing from a hostile message. A PutE or PutM that
  crossed the FwdGetS that made its sender a sharer leaves a phantom sharer.
  That is safe and costs one extra Inv later.
* Requests from a recorded sharer are served normally (GetS from a sharer gets
  ReadSend S and the sharer set is unchanged, and an Upgrade from a recorded
  sharer gets GrantM whether or not the core still holds the block).
* A GetS or GetM from the recorded owner cannot occur in legal traffic, since a
  core's requests for one block arrive in order, except after a recovery (see
  Uncorrectable errors), which can take a block from its owner without
  clearing the owner's other entries. It is answered with a ReadSend of E or M
  and logged as stale (type 9).
* Puts finish in the pipeline and use no tracker. Every GetS, GetM and Upgrade
  uses one request tracker from its decision until it retires.

Tracker id and generation
^^^^^^^^^^^^^^^^^^^^^^^^^

After reset every generation is 0, so the first use of a tracker carries 1,
and a new transaction takes the lowest free tracker id. Several region
evictions of one region (for different owners) can hold their locks at once.

Every message that the slice sends on behalf of a transaction (ReadSend,
GrantM, Inv, FwdGetS, FwdGetM, BackInv) carries the tracker id and generation
of the transaction. The generation of a tracker increases by one (modulo 256)
at every allocation. Data carries the tracker and generation of its ReadSend or
forward, and the requester's CompAck echoes tracker, generation and address.

One tracker id is never allocated again sooner than two cycles after its
previous allocation, because its CompAck or last acknowledgement cannot be
screened before the cycle after the decision. A generation can therefore recur
no sooner than 512 cycles after its previous use began.
Screening tells the uses of a tracker apart only if every acknowledgement
(InvAck, FwdAck, FwdData, WbData and CompAck) is screened no later than 511
cycles after the snoop or grant that it answers left the slice. The 511 cycles
are shared between the mesh and the cores on one side and the slice on the
other, as the table below gives them. The first share starts in the cycle in
which the snoop or grant leaves the slice, and each of the others where the one
before it ends.

=============================== ====== ==============================================
Share                           Cycles Ends when
=============================== ====== ==============================================
Mesh, cores and LLC bank        384    the first flit of the acknowledgement is valid
                                       on response in
Response in holds off the flit  40     response in takes the first flit
Further flits of a data message 4      response in takes the last flit
Screening                       80     the tracker screens the message
=============================== ====== ==============================================

The slice keeps its shares while the LLC bank keeps its bound (see "Ports").
The share of response in bounds every run of cycles with ``rsp_in_valid`` high
and ``rsp_in_ready`` low, and once response in has taken the head of a data
message it takes each further flit in the cycle in which it is offered. A
message is screened in the cycle after response in takes its last flit when
nothing waits ahead of it, and within the screening share in any case. The
mesh must offer the flits of a data message in consecutive cycles, or the gaps
count against the first share.

The LLC bank takes part in the first share only for a CompAck that answers
the Data of a ReadSend, which the bank sends. Time that an acknowledgement
spends in the mesh behind earlier messages counts against the first share,
also while response in holds those messages off. Response in takes FwdData and WbData only as fast as their Writes leave
the LLC port. With ReadSends and follow-ups waiting as well and a bank at its
bound, that can be one Write in 15 cycles, so a burst of data messages uses up
part of the first share.

Snoops and acknowledgements
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every snoop is answered by exactly one acknowledgement from its target, which
echoes tracker, generation, address and mask and comes after any data that the
snoop causes. The acknowledgement of Inv and BackInv is InvAck, that of FwdGetS
and FwdGetM is FwdAck.

Every tracker checks that each answer follows a snoop that has left the slice.
A region victim checks block by block. The owner's InvAck or WbData
for a block is accepted only when response in takes its last flit in a cycle
after the one in which that block's BackInv was valid on snoop out. A block
victim (S or EM) and a recovery check core by core. A core's InvAck or WbData is
accepted only when response in takes its last flit in a cycle after the one in
which the Inv or BackInv of that tracker to that core was valid on snoop out.
For a recovery this is the one BackInv that the core receives. A message that
comes earlier cannot answer its snoop, so it is rejected as not expected
(type 6), and the tracker still awaits the answer.

A request tracker checks core by core in the same way. A core's InvAck, FwdAck
or FwdData is accepted only when response in takes its last flit in a cycle
after the one in which the Inv, FwdGetS or FwdGetM of that tracker to that core
was valid on snoop out. An earlier one is rejected as not expected (type 6), and
the tracker still awaits the answer. Without this check a core could answer an
Inv that it has not yet received, and the grant could reach the requester while
that core still holds the block.

The cycle in which response in takes the last flit decides, however long the
message then waits in the slice before it is screened. A message taken in the
cycle of its snoop's flit or earlier is rejected (type 6) even when it is
screened after the snoop has left, for example while it waits behind the Write
of earlier data (see "Ordering rules"). A message taken in the cycle after the
snoop's flit is accepted whatever it waits behind. The check compares tracker,
generation and core, and for a BackInv of a region victim also the block that
the answer names. A CompAck answers no snoop and is never judged this way.

A request tracker awaits one acknowledgement per snoop it sent and the
requester's CompAck. The CompAck may arrive before, between or after the
acknowledgements. When the last acknowledgement arrives, the tracker sends its
follow-up (ReadSend M for GetM on S, GrantM for Upgrade). The tracker retires
when it has every acknowledgement and the CompAck. Until then the block is
locked: requests for it wait, so no snoop overtakes the grant before it.

For a forward, FwdAck's ``data_sent`` says whether the owner sent Data to the
requester. When it is 0, the tracker sends a ReadSend to the requester with the
grant of the forward (S for FwdGetS, M for FwdGetM) after the FwdAck.

Obligations of a cache
^^^^^^^^^^^^^^^^^^^^^^

The slice relies on the following behaviour of each private cache.

* A core has at most one request or Put outstanding per block. It sends a new
  request for a block only after the previous one completed (CompAck sent, or
  PutAck or Error received).
* Evictions send PutS from S, PutE from E and PutM with the data from M. The
  block waits in the writeback buffer until PutAck. A core that holds dirty
  data, including a dirty block in its writeback buffer, supplies that data in
  its snoop response.
* Inv: invalidate the block if held, then InvAck.
* BackInv: for every block of the mask that the core holds dirty (M, or dirty
  in the writeback buffer), send one WbData with that block's address, then
  invalidate every block of the mask, then send one InvAck.
* A block in the writeback buffer that has answered a FwdGetS, FwdGetM, Inv or
  BackInv is clean from then on, and its data is not supplied again.
* A PutAck reaches its core no later than 511 cycles after the lookup that
  decided its Put. The slice relies on this only for recovery.
* FwdGetS: if the core holds the block in E or M, or dirty in its writeback
  buffer, it sends Data with grant S to ``requester`` (echoing txn, tracker and
  gen), and if the block is dirty it also sends FwdData to the home. The block
  goes to S (or stays in the writeback buffer). Then FwdAck with
  ``data_sent`` 1. If the core does not hold the block, or holds it only clean
  in its writeback buffer, it sends FwdAck with ``data_sent`` 0.
* FwdGetM: as FwdGetS, but Data carries grant M, no FwdData is sent, and the
  core invalidates its copy.
* On Data or GrantM, the core installs the block with the grant and sends
  CompAck to the home.
* A core whose Upgrade crossed an Inv receives Data with grant M instead of
  GrantM, from the LLC bank or, when the block has a new owner by then, from
  that owner after a FwdGetM.
* Error: the request is dropped. For wrong home (after a mode change) the core
  sends it again to the home of the new mapping.

Evictions and folds
-------------------

A request that needs a new entry takes a way that its own decision frees (a
region entry whose last bit it clears), else the first invalid way of the set.
Otherwise the slice chooses a victim among the valid ways that no tracker has
locked and that the same decision does not touch (pseudo-LRU order, which is
not part of this interface). If every such way is locked, the request waits
until a tracker of that set retires.

* Fold: when lazy merge is on and the victim is a block entry EM {o} whose
  owner has a region entry for the victim's region in the same set, the block's
  bit is set in that region entry and no message is sent. If that region entry
  is locked, the victim is evicted instead. A fold counts as a merge.
* Block victim S {cores}: one Inv per sharer. The block is locked until every
  InvAck has arrived.
* Block victim EM {o}: one BackInv to o with the block's bit in the mask. A
  dirty owner answers with WbData, which the slice writes to the LLC.
* Region victim {o, presence}: one BackInv to o per present block, each with
  one bit in its mask, at most one every N cycles for that victim (N from the
  PACE register). The whole region is locked until the acknowledgement of the
  last block, and every WbData is written to the LLC.

A request tracker locks its block and the ways of the entries that track the
block after its decision (the new or extended entry, and the hit entry unless
the decision clears its bit or invalidates it). An eviction or recovery
tracker locks its block or its whole region. A lookup samples the locks two
cycles after it issues, so a decision made up to three cycles after a tracker
retired can still see that tracker's lock and take the conservative choice
(wait, or evict instead of folding).

An evicted entry leaves the directory at the decision, so the block or region
reads as I from then on, behind the lock. Every Inv and BackInv sent for an
eviction counts as a directory-induced invalidation.

Ordering rules
--------------

Where operations meet on one block, region, set or tracker, the outcome is as
follows.

* Requests for one block are decided in the order in which request in accepted
  them. A request that meets a lock, or an older request for the same block or
  region waiting in the retry queue, waits in the retry queue. Waiting requests
  are retried oldest first and ahead of new requests. A request that waits
  behind an older waiting request of its block or region takes over that
  request's wait condition, or is ready at once when the older one is being
  retried.
* Requests for different blocks of one region are decided in any order, except
  while the region is locked by an eviction. They then wait until the lock is
  released.
* Requests for different blocks of one set are decided in any order. Their
  order decides which ways are free and which entry becomes a victim.
* A request whose block or region is being evicted waits for the eviction to
  finish and then finds state I (for example a GetS arriving while its region
  is the chosen victim is answered with ReadSend E after the region's last
  InvAck).
* A request or Put for a block that a recovery locks waits for the
  recovery to finish. It is then decided against the entries that the
  recovery left, which no longer include the recovered entry.
* A Put that crosses a forward or an Inv for its block waits behind that
  transaction, then is decided against the new record (usually stale).
* A PutM or PutE that crosses a BackInv: the cache answers the BackInv from its
  writeback buffer, and the Put is later stale. No data is lost.
* A CompAck and the owner's FwdAck for one transaction may arrive in either
  order.
* WbData and FwdData are written to the LLC before the acknowledgement that
  follows them is counted, so every LLC command for a block that a later
  transaction sends comes after the write. The LLC bank executes commands for
  one block in order.
* A tracker id can be reused as soon as it retires. Acknowledgements of an
  earlier use are told apart by the generation and rejected, provided they
  keep to the delay bound under "Tracker id and generation".

Rejected and stale messages
---------------------------

================================= =========== ==================================== ========== ==========
Case                              Where       Response                             Counter    Log type
================================= =========== ==================================== ========== ==========
Reserved opcode on request in     ingress     Error (1) to src                     rejected   1
Wrong class on request in         ingress     Error (2) to src                     rejected   2
Address of another home           ingress     Error (3) to src                     rejected   3
Malformed message (length, head)  ingress     Error (4) to src, message dropped    rejected   4
Requester id out of range (>127)  ingress     dropped, nobody can be answered      rejected   5
Bad opcode on response in         ingress     dropped                              rejected   1 or 2
Acknowledgement not expected      tracker     dropped (data discarded)             rejected   6
Put that does not match           decision    PutAck, no change                    stale      7
Upgrade from a non-sharer         decision    served as GetM                       stale      8
Get from the recorded owner       decision    ReadSend E or M, no change           stale      9
Correctable ECC error             pipeline    corrected and written back           corrected  10
Uncorrectable body error          pipeline    recovery BackInv to every core       uncorr.    11
Uncorrectable key error           pipeline    way invalidated, uncontained         uncorr.    12
Mode write while busy             APB         PSLVERR                              refused    13
================================= =========== ==================================== ========== ==========

An acknowledgement (InvAck, FwdAck, CompAck) or data message (FwdData, WbData)
is accepted only when its tracker is active, its generation and address match,
and its source is awaited: a snooped core that has not yet answered and to
which that tracker's snoop has left, the recorded owner for a region victim
with the block's bit still pending and its BackInv sent (see "Snoops and
acknowledgements"), or the requester for a CompAck not yet received. WbData is
accepted only by an eviction or recovery tracker, never by a request tracker,
and only for a block that a snoop of that tracker named: the block of a block
victim, a block of a region victim whose BackInv has left, or a block of a
recovery's mask. InvAck is accepted only for an Inv or BackInv and must echo
the mask of the snoop that its core received: zero for an Inv, the block's bit
for the BackInv of a block victim in EM, the one block of a region victim's
BackInv, and the recovery mask for a recovery. FwdAck and FwdData are accepted only
for a forward. Anything else is rejected. An Upgrade from the
recorded owner is an Upgrade from a non-sharer (type 8), counted and logged
once.

A message with a source id above 127 is dropped on either input. On request
in, a message of another class or with a reserved opcode is answered at its
header. A malformed message is one whose first flit lacks ``head``, whose flit
count does not match its opcode, or that starts a new ``head`` before the
previous message's ``tail``. A header of a one-flit opcode without ``tail``,
or of a data opcode with ``tail``, is reported malformed at the header. A flit
without ``head`` where a header is expected is read as a header and rejected
by the first check that it fails in the order source id, reserved opcode and
class, and otherwise as malformed. After reset (see Reset) flits up to the first
``head`` are dropped without a record instead. When a message is rejected at a
flit without ``tail``, every flit after it up to the next ``head`` is dropped,
tails included, so a following ``head`` is not refused. The checks of a PutM that depend on its
length come first, so a PutM for another home receives its Error after its
tail. On response in, malformed messages are dropped and logged (type 4).

``req_in_ready`` is low for a PutM header while all eight request buffers are in
use, and ``rsp_in_ready`` is low for a FwdData or WbData header while all eight
response buffers are in use. A header that arrives inside an unfinished
message is refused for one cycle, in which the unfinished message is reported
malformed, and is accepted in the next.

Uncorrectable errors
--------------------

Each entry is stored as two copies of its key codeword (valid, format and tag)
and one body codeword (state and sharers, or owner and presence), each with
SECDED. A single-bit error in any word is corrected and the corrected entry is
written back. When one key copy is uncorrectable, the other copy is used and the
error counts as corrected.

When the body of a valid entry is uncorrectable, the tracking of that entry is
unknown, and the slice recovers it. The first lookup of the set that sees the
error (a request, a Put or a flush step) invalidates the way and starts a
recovery, and it changes nothing else. When several ways of the set read as
uncorrectable, it takes the lowest of them, and later lookups of the set take
the others one at a time. The request or Put of that lookup is not decided
there. It waits in the retry queue and is decided by a later lookup, like a
request that met a lock, and it waits for the end of the recovery only when
its block is one that the recovery locks. A lookup that finds no free tracker
for the recovery changes nothing, and its request waits until a tracker is
free.

A recovery takes one tracker and locks the entry's block, or every block of
its region for a region entry, from its decision on. It does this whatever
other trackers hold on those blocks, including a request tracker that is
still using the way. It sends its BackInvs only after every tracker that was
active at its decision and holds a block or region lock on one of those
blocks has retired, so no recovery BackInv overtakes a grant, a snoop or an
older recovery in flight, and no sooner than 512 cycles after its decision.
The delay lets every PutAck decided before the recovery reach its core first
(see Obligations of a cache), so a core that answers a recovery BackInv from
its writeback buffer does so only for a Put that the slice has not decided,
and that copy is the newest. It then sends one BackInv to each of the 128 cores,
in any order. Each carries the block address (for a region entry, the first
block of the region), the tracker and generation, and the recovery mask. For a
block entry the mask holds the block's bit. For a region entry it holds every
block of the region except those that another entry of the set tracks (see
below). Each core writes back every dirty block of
the mask with WbData and then answers with one InvAck that echoes the address
and the mask. The slice accepts a WbData of a recovery from a core that has
not yet answered, after that core's BackInv has left, for any block of the
mask as sent, and writes it to the LLC. A WbData for a block of the region
that the mask leaves out is rejected as not expected (type 6), and its data is
dropped. The slice keeps no record of the blocks already written back, so a
second WbData for a block of the mask is accepted and written again. The lock
is released after the 128th InvAck.
Recovery BackInvs count in CNT_DIRINV.

Other entries that track blocks of the recovered region (block entries and
the region entries of other owners) are left as they are, and their blocks
are left out of the mask. A block is tracked by one entry at a time, so the
lost entry tracked none of them, and its owner holds such a block only as the
other entry records it. A BackInv for such a block would take a copy that the
other entry still names, and a later Upgrade from that core would be granted
without data. The blocks left out are those of every other valid way of the
set, as the recovering lookup sees it after the decisions ahead of it, whose
key and body both read correctly: the block of a block entry of the region,
and the present blocks of a region entry of the region. A way with a lost key
or another lost body leaves nothing out, because what it tracks is unknown. A
flush step that recovers builds its mask in the same way. The lock still
covers every block of the region.

An uncorrectable body in an invalid entry loses nothing and counts as
corrected.

Errors are counted by the lookups that see them, flush steps included. ``CNT_CORR`` counts lookups,
not ways. A lookup adds one to ``CNT_CORR`` and writes one log record when at
least one way of its set reads with a correctable error, and adds one to
``CNT_UNCORR`` when at least one way reads as uncorrectable. Its one record
has the worst type that it saw and names one way (see "Error log"). A lookup sees the
set as the macros hold it with every write record of the lookups of that set
issued three or more cycles before it applied. The records of the two lookups
issued one and two cycles before it are still on their way, so a way that they
rewrite reads with its old error and is counted again.

A lookup that invalidates no lost key writes back one corrected way, chosen as
follows. The slice keeps a
scrub start of 4 bits, which is 0 after reset. The lookup takes the first way
with a correctable error at or above the start, wrapping past way 15, and the
start then becomes the way after it. The start advances on every lookup that
adds to ``CNT_CORR``, in any set. The write-back is dropped when one of the
two lookups issued one and two cycles before writes the same way, because that
record rewrites the way already. Every other way that a lookup rewrites for its
decision is clean from then on. The other corrected ways of the set are left in
the macros and are counted and written back by later lookups of the set.

With these rules, ``k`` single-bit errors in distinct ways of one set add
exactly ``k`` to ``CNT_CORR`` when the lookups of that set are issued three or
more cycles apart and their decisions rewrite none of those ways (for example
Puts that do not match). A way with a hard fault adds one for every lookup of
its set. When lookups of the set are closer or their decisions rewrite the
erroneous ways, ``k`` errors add at least ``ceil(k / 4)``, because a record
rewrites at most four ways, and at most one for each lookup of the set issued
before the last of those ways is rewritten.

When both key copies are uncorrectable, the address of the entry is lost. The
first lookup of the set that sees it invalidates the way, and it decides its
own request or Put beside the invalidation as usual, with that way counted as
locked. That lookup writes back no corrected way. No message is sent, since no
core can be told, so the blocks that the entry tracked stay in the caches
untracked. The error is logged as uncontained (type 12), and you must treat it
as a loss of coherence at an unknown address. Because the lookup is decided, a
word with a hard fault in both key copies does not stop its set. When a set
holds both kinds of error, the lookup recovers the lowest lost body and
invalidates the lowest lost key in the same record, and its request waits as
for a recovery. A flush step invalidates lost keys in the same way and treats
a set as empty once every way that it could evict is invalid or holds a lost
key, so lost keys can outlast a mode change and are invalidated by later
lookups.

Registers
---------

APB4, 32-bit registers at word offsets. Reads of unmapped offsets return 0 with
PSLVERR. A write to an unmapped offset also completes with PSLVERR, changes
nothing and is neither counted nor logged. ``pready`` is high in every access
phase (no wait states).

====== ============= ====== ===========================================================
Offset Name          Access Fields
====== ============= ====== ===========================================================
0x000  ID            RO     0x425A4401
0x004  PARAMS        RO     [7:0] cores-1 (127), [11:8] ways-1 (15), [15:12] log2 sets
                            (10), [23:16] trackers-1 (63), [31:24] retry entries-1 (31)
0x008  STATUS        RO     [0] reset walk running, [1] mode change running (drain,
                            flush walk or LLC flush), [2] flushed and waiting for the
                            commit, [3] idle (no tracker active, retry queue empty)
0x00C  MODE          RW     [2:0] log2 region size (0 to 4, reset 3), [4] hashed
                            mapping (reset 0), [5] lazy merge (reset 1). Reads the
                            last accepted write, which applies at the commit.
0x010  CONTROL       WO     [0] commit the pending mode while flushed (reads 0)
0x014  PACE          RW     [7:0] BackInv interval N of a region victim, cycles
                            (reset 8, 0 acts as 1). A victim's interval is reloaded
                            from PACE when each of its BackInvs leaves snoop out, so
                            a write applies from the next interval of every victim
                            already sending.
0x018  IRQ_EN        RW     [0] rejected, [1] stale, [2] corrected, [3] uncorrectable,
                            [4] refused (reset 0x1D)
0x01C  IRQ_STATUS    W1C    same bits, set when an event of the class is logged
0x020  ERR_INFO      RW     [0] valid, [1] overflow, [7:4] type, [15:8] source,
                            [19:16] way, [20] region entry; writing 1 to bit 0
                            clears the log
0x024  ERR_ADDR_LO   RO     block address bits 31:0 of the first error, or its
                            set index in [9:0] for a lost key (type 12)
0x028  ERR_ADDR_HI   RO     [9:0] block address bits 41:32
0x02C  ERR_COUNT     RO     errors logged since the log was cleared (saturating)
0x040  CNT_LOOKUP    RW     lookups decided (requests, retries included, flush steps
                            not counted)
0x044  CNT_REGION    RW     decided requests, Puts included, that hit a region bit
0x048  CNT_DEMOTE    RW     demotions
0x04C  CNT_MERGE     RW     folds of a block entry into a region entry
0x050  CNT_DIRINV    RW     Inv and BackInv messages sent for evictions, flush
                            evictions included, and recovery
0x054  CNT_REJECT    RW     rejected messages
0x058  CNT_STALE     RW     stale Puts, Upgrades and Gets
0x05C  CNT_CORR      RW     corrected ECC errors
0x060  CNT_UNCORR    RW     uncorrectable ECC errors
0x064  CNT_REFUSED   RW     refused mode writes
====== ============= ====== ===========================================================

Counters are 32 bits, wrap, reset to 0, and are cleared by any write. The error
log keeps the first error after it was cleared with its type, source, way,
region flag and address. Every logged error, the first included, increments
ERR_COUNT, and every error after the first sets the overflow bit. A refused MODE write is
logged with source 0 and address 0. Writes to read-only registers are ignored
without an error, and ``pstrb`` and ``pprot`` are not decoded. ``irq`` is
high while any bit of IRQ_STATUS is set whose IRQ_EN bit is set. Stale events
are logged like errors, but their class is disabled for the interrupt at reset.

Error log
---------

The log keeps one record with a type, a source, a way, a region flag and a
42-bit address field (ERR_ADDR_HI bits 9:0 above ERR_ADDR_LO). A record of a
rejected, stale or refused event carries the source id and the block address
of the message that caused it, or source 0 and address 0 for a refused MODE
write, and its way and region flag are 0. An ECC record names the way that the
lookup found in error and carries source 0. ERR_INFO bits 3:2 and 31:21 read 0.

====== ================ ====== ========================= ==================================================
Type   Error            Way    Region flag               Address field
====== ================ ====== ========================= ==================================================
10     corrected        way    1 for a region entry      the block address of a block entry, or the first
                                                         block of a region entry (the block-index bits
                                                         below the applied region size are 0)
11     lost body        way    1 for a region entry      as for type 10, since the key is intact
12     lost key         way    0                         the set index in bits 9:0, every other bit 0
====== ================ ====== ========================= ==================================================

The lookup rebuilds the address of types 10 and 11 from the corrected key, the
set and the applied mode, as it rebuilds the address of a victim. Every ECC
record comes from the read of a lookup at S3, flush steps and lookups that only
write back a corrected way included, so all of them have this layout. A lookup
that sees several errors logs one record, of the worst type it saw, with the
way chosen as follows:

* a lost key (type 12): the lowest way read with both key copies lost;
* else a lost body (type 11): the lowest way read with a lost body;
* else a corrected error (type 10): the corrected way that the lookup offers for
  write-back (see Uncorrectable errors).

Ways are judged as the lookup reads them, so a way that one of the two lookups
of the set issued just before it rewrites is named again, as it is counted
again. A corrected error in an invalid way is logged with region flag 0 and the
address that its stored tag gives, which names no tracked block.

A lookup that reads both a lost key and a lost body logs two errors, and only
the lost key has a record. The lookup adds 2 to ERR_COUNT and sets the overflow bit,
as two errors logged one after the other would, and both errors set IRQ_STATUS
bit 3 (uncorrectable). When the log was empty, the lost key's record becomes
the first record. The address of the lost body is in no record. Both errors are
logged whatever the lookup decides, so a lookup that finds no free tracker for
the recovery and changes nothing logs two, and so does a lookup that reads the
two ways again because the record of a lookup one or two cycles ahead of it,
which invalidates them, has not yet applied.

Writing 1 to ERR_INFO bit 0 clears the way and the region flag with the rest
of the record.

Modes
-----

The mode (region size, hashed or plain mapping, lazy merge) that the slice
applies is changed in two phases, so that no slice grants a block under the new
mapping while another still tracks it under the old one. Each slice first
drains and flushes itself and reports flushed. You then commit the new mode in
every slice. Commit only after every slice shows flushed.

A MODE write is accepted when the slice runs normally: the reset walk has
ended, no mode change is running and the slice is not flushed and waiting for
its commit, and the region size field is 4 or less. From the next cycle MODE
reads the written value, STATUS bit 1 is set and the slice works through the
steps below. It keeps the applied mode until the commit, for every lookup and
for the addresses that it rebuilds from the directory.

1. Drain. Request in stops accepting new messages (``req_in_ready`` stays low
   for every header flit), and a message whose header was already accepted is
   received to its tail. Every accepted request is decided, every tracker
   retires and the retry queue empties. Response in and the LLC port keep
   working throughout.
2. Flush walk. The slice walks the sets from 0 to 1,023 and evicts every valid
   entry exactly as a victim is evicted (see Evictions and folds): an Inv to
   every sharer of a block entry in S, one BackInv to the owner of a block entry
   in EM, and one paced BackInv per present block of a region entry, with
   every WbData written to the LLC. A flush eviction never folds. The victim
   of a step is the lowest valid way of the set that no tracker has locked.
   A step that sees an uncorrectable way recovers or invalidates it as any
   lookup does (see Uncorrectable errors) before it evicts from that set.
   When every remaining way of a set is locked, or no tracker is free, the set
   is walked again later. Steps of the walk overlap in the pipeline, so a flush
   eviction can come from a set up to eight above the lowest set that still
   holds a valid entry, but never further. Flush evictions are not lookups and do not count in
   CNT_LOOKUP. Their Inv and BackInv messages count in CNT_DIRINV.
3. LLC flush. When the walk has left every set empty, every tracker is idle,
   the retry queue and the data buffers are empty and every Write has its
   WriteDone, the slice sends one Flush command (``llc_req_op`` 3, every other
   field 0) and waits for FlushDone.
4. Flushed. STATUS bit 1 clears and bit 2 is set. Request in stays stopped.

Writing 1 to CONTROL bit 0 while STATUS bit 2 is set applies the pending mode
at the end of the write's access phase, clears STATUS bit 2 and reopens
request in. A write to CONTROL at any other time, or with bit 0 clear, changes
nothing and completes without an error.

Requests that reach the slice after the commit are checked against the new
mapping. One whose home is now another slice is answered with Error (wrong
home, code 3), counted as rejected and logged (type 3), and its sender sends
it again to the home of the new mapping. A Put answered this way has nothing
left to write, because the flush took its data from the writeback buffer.

A MODE write is refused with PSLVERR during the reset walk, from an accepted
MODE write until the commit, and when its region size field is above 4. A
refused write changes nothing, counts in CNT_REFUSED and is logged with type
13, source 0 and address 0.

A WbData or acknowledgement that arrives while request in is stopped is
screened as at any other time, so stray messages are rejected and logged as
usual. The Flush waits for a data buffer that such a message holds.

Reset
-----

While ``rst_n`` is low, ``req_in_ready``, ``rsp_in_ready``, ``llc_rsp_ready``,
``snp_out_valid``, ``rsp_out_valid``, ``llc_req_valid`` and ``irq`` are low, and
registers take their reset values. A reset during a mode change ends it: the
slice comes out of reset in the reset mode with no mode change running, and
the pending mode is lost. After reset the slice writes every set of
the array with invalid entries (256 cycles). ``req_in_ready`` stays low until
that walk ends. Response in and the LLC response port accept from the first
cycle after reset. Inbound flits are dropped until a flit with ``head``. Credit
counters restart at their reset values, so the mesh links, cache models and LLC
bank must be reset together with the slice, and caches drop their contents. APB
accesses work from the first cycle after reset. ``pready`` is low in reset, so an
APB transfer whose setup phase falls in reset, or whose access phase is held
through reset, completes in the first cycle after reset, as a transfer whose
setup phase is in that cycle would. It reads the reset values, gets PSLVERR at
an unmapped offset, and a write takes effect then. A MODE write is refused,
since the reset walk is running.

Performance
-----------

================================ ======================================================
Item                             Value
================================ ======================================================
Lookup                           5 cycles, from issue (S1) to decision (S5)
Request to first outbound flit   at most 8 cycles from the cycle request in accepts a
                                 one-flit request that meets no hold to the cycle its
                                 first message is valid on a free port
Throughput                       one request in every cycle in which the write-buffer
                                 hold lets S1 issue, and at most 64 / occupancy
                                 requests per cycle, for conflict-free traffic
                                 (requests that meet on no block or region while in
                                 flight and cause no eviction). Traffic that keeps a
                                 share f above 1/2 of its lookups in one array bank
                                 runs at no more than 1 / (2 f), which is half a
                                 request per cycle when every set falls in one bank.
Array bank rate                  every lookup that writes a new record takes two
                                 cycles of its bank, one for the read at S1 and one for
                                 the drain of the record, because a way bank is a
                                 single-port macro that takes one read or one write
                                 per cycle
Write-buffer hold                S1 issues nothing in a cycle in which the backlogs of
                                 the four banks, defined below, add up to 16 or more.
                                 The 16 write slots are shared, so the backlogs of all
                                 banks count together.
Array bank of a set              the XOR of the five 2-bit pairs of the set index
Storm                            every accepted request completes within 4,000 cycles
                                 when acknowledgements return within 200
================================ ======================================================

The storm bound applies to traffic that spreads over blocks, such as every
core streaming private regions into one set while two cores alternate stores
inside one region. Requests that queue for one block are served one at a time
in arrival order, so the last of many such requests waits for every earlier
transaction of that block.

The occupancy of a request is the number of cycles from its issue into S1 to
the retirement of its tracker. A request issues into S1 four cycles before its
decision at S5. Its tracker retires in the second cycle after the cycle in
which its last acknowledgement or CompAck is accepted on response in. This holds
when no earlier message or Write of earlier data is still queued at response in
and no other tracker retires in that cycle. Otherwise the tracker retires
later, since one tracker retires per cycle.

The backlog of a bank in a cycle is the number of lookups in that bank that
have issued into S1 and whose write records are not yet in its macros. A bank
drains one record in every cycle in which S1 does not read it, whether S1
issues to another bank or issues nothing, but a record reaches the buffer only
at the end of S5, four cycles after its read. You can therefore find the
backlog from the issue cycles alone. It is the largest excess, over every
stretch of consecutive cycles that ends in the previous cycle, of the lookups
issued to the bank in the stretch over the cycles of the stretch, from its
sixth on, in which S1 does not read that bank. For example, when the other
banks have no backlog, 15 consecutive lookups in a bank without one are
absorbed, and 16 hold S1 in the cycle after the 16th. Runs of 15 in bank 0,
then in bank 1, then in bank 2 are absorbed as well, because each bank drains
while the next one is read.

In terms of the order of banks alone, S1 holds no lookup while no stretch of
consecutive lookups, up to and including that lookup, gives one bank more than
11 lookups more than the other three banks together. A stretch in which one
bank takes 16 or more lookups more than the others is held at least once,
before one of its lookups after the first or before the lookup that follows
it. A lead of 12 to 15 can be held, depending on the banks of the lookups
around the stretch.

These rules are for traffic in which every lookup writes one new record, as
conflict-free requests do. A record that rewrites every way of a buffered
record of its set takes that record's place in the buffer, so its lookup costs
the bank only its read (back-to-back extensions of one region entry, for
example).

The throughput of a run is measured over a window that starts at the 500th
decided request and spans a whole number of 64-request groups, ending at or
before the 500th-from-last decided request. It is the number of requests in
that window divided by the cycles between the decisions at its two ends. Whole
groups are used because at a fixed occupancy above 64 cycles the requests
issue in bursts of 64, and a window cut inside a burst would misstate the
rate. The occupancy is the mean over the same requests of (cycle of the
tracker's retirement minus cycle of the request's issue into S1). The counting
resolution is one request over the window's cycles. The pass line is the rate
that the write-buffer hold gives for the order of banks of the stream, at
most 64 / occupancy, less 1 / window cycles. That rate is 1 for a stream in
which no stretch gives one bank a lead of more than 11 lookups. For a stream
that repeats runs of lookups in one bank, each followed by a single lookup in
another bank, it is 1 / (2 f), where f is the share of that bank over the
window.

Request in is served in arrival order. A GetS, GetM or Upgrade waits at request
in while every tracker is in use or promised to a request already accepted, and
the messages behind it wait with it, Puts included. The first-flit bound applies
to a request that meets no such hold and finds free egress and write slots.
Acknowledgements, CompAcks and data on response in never wait for request in.
