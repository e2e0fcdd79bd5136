# Brazos-DIR

Brazos-DIR is the coherence directory slice of one tile in a 128-tile server
processor. It tracks every block of its home that a private L2 cache holds,
decides each MESI transaction, sends snoops and grants, and commands the tile's
LLC bank, which moves the data. Each of its 16,384 entries (16 ways of 1,024
sets) holds either one block with a 128-bit sharer vector or one private region
of up to 16 blocks with a 7-bit owner and a presence bitmap. The organization is
the cost-effective dual-grain directory of "Analysis and Implementation
Alternatives of Multi-grain Coherence Directories" (sections 3.3, 5 and 6).

This is release 1.0 of the slice.

```
                request in           response in
                    |                     |
               +----v---------------------v----+
               |          bzd_ingress          |--- Error ---------------+
               +----+--------------+-----------+                         |
                    | requests     | acks, data                          |
               +----v--------+  +--v-----------+  follow-ups   +---------v------+
               | bzd_lookup  |<>| bzd_tracker  |-------------->|  bzd_protocol  |--> snoop out
               |  S1 .. S5   |  | 64 trackers  |<-- BackInv ---| decision table |--> response out
               +-+-----+---+-+  | retry queue  |    sent       | egress queues  |<-> LLC port
                 |     |   |    +--------------+               +--^-------^-----+
     +-----------v-+ +-v---v-------+   S5 decisions -------------+       |
     | bzd_dirarray| |  bzd_evict  |---- paced BackInv ------------------+
     | 16 ways     | | victim/fold |
     | write buffer| | flush walk  |     bzd_csr: APB, mode change, counters, log
     +-------------+ +-------------+
```

## Features

- Dual-grain entries selected by a per-way format bit, with same-set mapping so
  that one set read finds every block and region entry of a region.
- Region sizes of 1, 2, 4, 8 or 16 blocks, plain or XOR-hashed home and set, and
  lazy merge on or off, applied at run time through the slice's own drain,
  flush walk, LLC Flush and the host's commit.
- Demotion of a private region block when a second sharer arrives, and lazy fold
  of an EM block entry into its owner's region entry on eviction, judged on the
  entries patched with the two previous decisions to the set.
- A five-stage lookup pipeline that issues at most one lookup per cycle, with
  write-buffer patch, two-decision bypass, lock broadcast, victim collision and
  issue hold.
- 64 transaction trackers credited at issue, with block and region locks,
  generation-screened acknowledgements, an age-ordered 32-entry retry queue, and
  owner acknowledgements accepted only after their BackInv has left.
- Paced back-invalidation of region victims, with every writeback sent to the LLC.
- SECDED on two copies of every key word and on every body word, with corrected
  ways written back one per lookup in rotating order.
- Recovery of an entry whose body is lost: the way is invalidated, its block
  or region is locked, and after older transactions on it have retired one
  BackInv with the block or region mask goes to every core, whose dirty blocks
  are written back to the LLC. An entry whose two key copies are lost is
  invalidated and logged as uncontained.
- A region recovery leaves out of its BackInv mask every block that another
  entry of the set tracks, so those entries stay exact.
- Every InvAck, FwdAck, FwdData and WbData is judged by the cycle in which
  response in took its last flit, so an answer that came before its snoop is
  rejected however long it waits behind earlier messages.
- Error-log records of ECC errors name the way, the entry format and the
  block or region address, or the set of a lost key.
- One write buffer of 16 records shared by the four array banks, holding only
  the ways that a decision writes.
- Build sizes: the number of cores, trackers, sets and retry entries is set at
  build time from four package macros. The full size is the product; reduced
  sizes serve the proofs and the layout.
- Mesh ports of 16-byte flits with valid/ready and credits, a one-beat LLC port,
  and APB4 registers with event counters, an error log and an interrupt.

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, flits, messages, protocol, ordering, errors, registers, modes, reset |
| doc/microarchitecture.rst | units, interfaces, pipeline timing and hazards |
| doc/pipeline.rst, doc/array.rst, doc/tracker.rst, doc/egress.rst, doc/evict.rst, doc/csr.rst, doc/ecc.rst | unit notes |
| doc/design_review.rst | design-review findings and the tests that cover them |
| doc/protocol_models.rst | the Murphi protocol models, their cut-downs and findings |
| doc/verification.rst | reference model, harness, test plan and how to run the tests |
| doc/timing.rst | synthesis and timing |
| doc/mutants.rst | planted faults and their results |
| sw/include/bzd_regs.h | register header |
| tools/README.rst | the team tools, their versions and which one runs each step |

## Running the tests

```
make ci
```

runs lint (Verilator -Wall and slang), elab (synthesis lint for latches, loops
and undriven or multiply driven nets), every unit and top-level test under the
simulator and Verilator, line and branch coverage (doc/coverage.rst), the
SymbiYosys proofs of the tracker unit and the planted faults of the mutant
table. `.ci/run` installs what is missing and
calls it. `make help` lists the other targets: `model` (Murphi), `synth`,
`pnr` (layout at the layout size and equivalence of the routed netlist),
`gls` (gate-level tests of the synthesized netlist) and `regress` (the long
random regression, doc/verification.rst).

Lint and elab run at the full size and at the reduced proof and layout sizes
of `rtl/sizes.mk`. `SIZE=proof` or `SIZE=layout` selects a reduced build for
synthesis and the proofs (microarchitecture document, section "Build sizes").
Every test and every figure below is at the full size unless its row names another.

## Measured results

Figures are from seed 1 under Verilator unless the target says otherwise.

| item | requirement | measured | make target |
| --- | --- | --- | --- |
| lookup | 5 cycles | 5 cycles (S1 to S5, S1 in the cycle after request-in acceptance) | `make test-top_perf` |
| request to first outbound flit | at most 8 cycles | 6 cycles on snoop out, response out and LLC request | `make test-top_perf` |
| throughput, occupancy 32, 60 and 64 cycles | 1 request per cycle | 1.0000 | `make test-top_throughput` |
| throughput, occupancy 96 cycles | 64 / 96 = 0.6667 | 0.6667 | `make test-top_throughput` |
| throughput, occupancy 128 cycles | 64 / 128 = 0.5000 | 0.5000 | `make test-top_throughput` |
| throughput, occupancy 192 cycles | 64 / 192 = 0.3333 | 0.3333 | `make test-top_throughput` |
| throughput, sets drawn at random, occupancy about 30 and 58 cycles | 1 request per cycle | 1.0000 at occupancy 30.0 and 58.0 (11,776 requests in 11,776 cycles, from streams of 12,800) | `make test-top_throughput` |
| throughput, half the lookups in one array bank, occupancy 30 cycles | 1 request per cycle | 1.0000 | `make test-top_throughput` |
| throughput, two thirds of the lookups in one array bank, occupancy 30 cycles | 1 request per cycle | 0.7499, known issue | `make test-top_throughput_bank` |
| throughput, alternating runs of 20 lookups in one array bank and 20 elsewhere, occupancy 30 cycles | 1 request per cycle | 0.8894, known issue | `make test-top_throughput_bank` |
| throughput, every set in one array bank, occupancy 34 cycles | 1 request per cycle | 0.5000, known issue | `make test-top_throughput_bank` |
| write-buffer hold, streams that load one bank more than the others | held cycles of the hold rule (specification) | every lookup as predicted, seeds 1 and 2 | `make test-top_throughput_hold` |
| storm, worst request completion | 4,000 cycles with acks within 200 | 531 cycles (one set), 524 cycles (one bank, retry queue full), PACE 8 | `make test-top_storm` |
| compression, region size 8, 32,768 private blocks | no directory-induced invalidation | 0 | `make test-top_compress` |
| compression, block-only mode, same trace | some | 16,384 | `make test-top_compress` |
| line and branch coverage of the RTL | 90% each | 99.8% of lines, 99.3% of branches (doc/coverage.rst) | `make coverage` |
| longest acknowledgement delay in any test | 511 cycles (specification) | 448 cycles | `make test` |
| clock, ASAP7 slow corner | 360 MHz (2.78 ns) | met, setup slack 0 ps by the layout estimate, hold +15.6 ps at the fast corner | `make synth` |
| size | | 511,141 cells, 248,961 um2, 78,821 flip-flops, 64 + 2 macros | `make synth` |
| shortest period, speed build | | 1,713 ps by the layout estimate | `make synth SYNTH_GOAL=speed` |
| size of the layout build (16 cores, 8 trackers, 128 sets, 8 retry entries) | | 190,085 cells, 202,716 um2, 29,007 flip-flops, 64 macros, setup slack +1 ps by the layout estimate | `make pnr` (`pnr-synth`) |
| flip-flops of bzd_dirarray | at most 20,000 | 14,989 | `make synth` |
| layout at the layout size, port clock | each port check from the first or last clock arrival of the tile's own tree (doc/timing.rst) | 315.89 to 633.30 ps (WC), 200.23 to 377.82 ps (BC) | `make pnr` |
| layout at the layout size, setup at the slow and fast corners | no negative slack | +265.94 ps (WC), +840.06 ps (BC) | `make pnr` |
| layout at the layout size, hold at the slow and fast corners | no negative slack | +43.14 ps (WC), +17.31 ps (BC) | `make pnr` |
| layout at the layout size, routing | every net routed, no router DRC violation | 279,576 of 279,576 nets, 0 violations | `make pnr` |
| layout at the layout size, size | | 190,085 cells after synthesis, 272,090 after layout, 64 macros, die 679.5 um square | `make pnr` |
| layout at the layout size, run time | | synthesis 99 s, layout 1,297 s, equivalence 353 s (29 min 9 s) in one call on 8 shared cores | `make pnr` |
| routed netlist equal to the RTL of its size | proved | proved (exit 0) in 353 s | `make pnr` |
| no two trackers hold one block, each acknowledgement count reaches zero once | proved | proved by k-induction at the proof size; bounded at full size (13 and 12 cycles) | `make formal-ci` |
| clean `.ci/run` on 8 cores | 30 minutes | 11 min 58 s (lint, elab, test, coverage, proofs and mutants) | `.ci/run` |
| long random regression, 50 seeds each | passes | 500 of 500 runs passed in 1,572 s; longest acknowledgement delay 420 cycles, 432 with screening (doc/verification.rst) | `make regress` |
| synthesized netlist, one top-level test | passes | top_directed passes under the simulator, equal to the RTL at every port | `make gls` |
| synthesized netlist from X, control outputs after reset | known | 0 or 1 in every cycle of 800 after reset, four-state simulator run | `make gls` |

Throughput is measured over whole groups of 64 requests from the 500th decided
request, with occupancy counted from issue into S1 to the tracker's retirement
(doc/interface.rst, "Performance"). The pass line is the target less one
request over the window.

## Layout

`make pnr` synthesizes the slice at the layout size of `rtl/sizes.mk` and lays
it out under the stock OpenROAD flow on ASAP7 with `syn/pnr/config.mk` and
`syn/pnr/bzd_pnr.sdc`, then proves the routed netlist equal to the RTL of the
same size and reads the reports with `syn/pnr/report.py`. Every port is timed
against a register of a neighbouring tile behind a tree like this tile's own:
input setup and output hold from the last clock arrival at this tile's
registers, input hold and output setup from the first, each corner from its
own routed tree.

The full design (511,141 cells) is past the 40,000 cells beyond which a block
is laid out at a reduced size, so the layout size reduces the four size
macros to 16 cores, 8 trackers, 128 sets and 8 retry entries. The 40,000
cells are not a size that the reduced build must reach. The four macros scale
only the sharer vectors, the tracker pool, the retry queue and the rows of
each way bank, so the layout build keeps the 16 ways, the four banks, the
five-stage pipeline, the 64 way macros and every unit, and the paths between
units are laid out too. It comes to 190,085 cells, most of them in the block
buffers of the ingress and the 16-way datapath of the directory array, whose
width the macros do not set. A trial synthesis of an earlier RTL at 8 cores
and 4 retry entries came to 164,068 cells, only 1% fewer, so the layout size
keeps 16 cores and 8 retry entries, and 128 sets is the smallest count that
keeps every way bank on its macro. doc/timing.rst gives the configuration and
the full results, and tools/README.rst names the tools that run each step.

## Known issues

- Conflict-free traffic that loads one array bank more than the others misses
  the requirement's one request per cycle. Each way bank is a single-port
  macro, and every lookup reads its bank and later writes it, so the
  write-buffer hold of the interface specification, section "Performance",
  can stop request in once one bank leads the others by more than 11 lookups
  over a stretch, and does at a lead of 16. A share f above one half in one
  bank gives at most 1/(2f).
  `make test-top_throughput_bank` measured 0.7499 with two thirds of the
  lookups in bank 0, 0.5625 with eight ninths, 0.8894 with alternating runs of
  20 in bank 0 and 20 elsewhere (half of them in bank 0) and 0.5000 with every
  set in bank 0. It is listed in `dv/known_issues.txt`. No change within the
  architecture brings a one-bank stream to one request per cycle (design
  review, "Bank share of conflict-free traffic").
- The layout times each port from the first or last clock arrival of this
  tile's own tree at each corner. Skew between the clock roots of two tiles is
  not modelled (doc/timing.rst, "Layout").
- The harness injects an ECC error into a set after 32 cycles without a
  decision to it (48 in random injection), on the assumption that the set's
  records have left the write buffer by then. A record waits at most 29 cycles
  while every lookup writes, but lookups that write nothing (parked or
  re-parked lookups, and Puts or hits that change nothing) read their bank
  without taking a write slot, so a run of them stops that bank's drain for as
  long as it lasts. No test measures such a wait. A record still buffered would
  overwrite the flip, and `top_ecc_random` checks its single-bit flips only
  through a nonzero `CNT_CORR`, so it could miss one.
- A Put waits behind a GetS, GetM or Upgrade that request in holds for a
  tracker credit, so its first flit can come later than 8 cycles while every
  tracker is in use (design review C7).
- The scrub rotation is shared by all sets, so the bound on write-back of
  corrected ways holds only while no other set reports a correction in between.
- Lock exclusion and the acknowledgement count are proved by k-induction only
  at the proof size (8 cores, 8 trackers, 64 sets, 4 retry entries). At full
  size they are bounded (locks 13 cycles, count 12 cycles with snooped cores
  0 to 7), and the hold, retry and progress proofs are bounded at every size
  (doc/verification.rst, "Formal proofs"). Two lemmas of the induction proofs
  describe the harness's lookup pipeline and have no concurrent form in the
  bound checker.
- A word with a hard fault in its key copies keeps its set from flushing that
  way, so lost keys can outlast a mode change. Several lost keys in one set are
  invalidated one per lookup, and each lookup counts them again.
- A recovery takes WbData for a block of its mask until that core's InvAck,
  and every copy is written to the LLC, as the specification allows. The slice
  keeps no record of which blocks a recovery has already written back.
- The slice's share of the 511-cycle acknowledgement bound (80 cycles to
  screening and 40 of stall on response in, with the LLC bank accepting every
  command within 4 cycles) is derived from the RTL by reading and checked in
  simulation by the slice monitor. It is not proved. A burst of FwdData and
  WbData can slow response in to about one data message every 15 cycles while
  ReadSends and follow-ups share the LLC port, and that wait counts against
  the mesh's share.
- The harness's acknowledgement budget (arrival at the response port within
  479 cycles, 32 left for the slice) predates the specification's split of
  the 511 cycles (384 for the mesh, cores and LLC bank, 124 for the slice),
  and directed tests offer held answers up to about 450 cycles late. The
  harness relies on the slice's measured figures, not its shares
  (doc/verification.rst, "Acknowledgement budget").
- The harness answers requests that a new mapping sends to another home from a
  stand-in home that serves them from memory, so coherence at other homes is
  not modelled.
- A random fold one to four cycles before a lookup of the folded block is
  reached only now and then in random traffic. The directed tests cover it.
- Timing paths within 100 ps of the clock are listed in doc/timing.rst.
