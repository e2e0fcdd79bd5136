# Brazos-DIR

Brazos-DIR is the coherence directory slice of one tile in a 128-tile server
processor. It tracks every block of its home that a private L2 cache holds,
decides each MESI transaction, sends snoops and grants, and commands the tile's
LLC bank, which moves the data. Each of its 16,384 entries (16 ways of 1,024
sets) holds either one block with a 128-bit sharer vector or one private region
of up to 16 blocks with a 7-bit owner and a presence bitmap. The organization is
the cost-effective dual-grain directory of "Analysis and Implementation
Alternatives of Multi-grain Coherence Directories" (sections 3.3, 5 and 6).

```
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
```

## Features

- Dual-grain entries selected by a per-way format bit, with same-set mapping so
  that one set read finds every block and region entry of a region.
- Region sizes of 1, 2, 4, 8 or 16 blocks, plain or XOR-hashed home and set, and
  lazy merge on or off, in a mode register (see the known issues for applying a
  new mode).
- Demotion of a private region block when a second sharer arrives, and lazy fold
  of an EM block entry into its owner's region entry on eviction.
- A five-stage lookup pipeline at one lookup per cycle, with write-buffer patch,
  two-decision bypass, lock broadcast, victim collision and issue hold.
- 64 transaction trackers with block and region locks, generation-screened
  acknowledgements and an age-ordered 32-entry retry queue.
- Paced back-invalidation of region victims, with every writeback sent to the LLC.
- SECDED on two copies of every key word and on every body word.
- Mesh ports of 16-byte flits with valid/ready and credits, a one-beat LLC port,
  and APB4 registers with event counters, an error log and an interrupt.

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, flits, messages, protocol, ordering, errors, registers, reset |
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
and undriven or multiply driven nets) and every unit and top-level test under
the simulator and Verilator. `.ci/run` installs what is missing and calls it.
`make help` lists the other targets: `model` (Murphi), `formal`, `synth` and
`mutants`.

## Measured results

| item | requirement | measured | make target |
| --- | --- | --- | --- |
| lookup | 5 cycles | 5 cycles (S1 to S5, S1 in the cycle after request-in acceptance) | `make test-top_perf` |
| request to first outbound flit | at most 8 cycles | 6 cycles on snoop out, response out and LLC request | `make test-top_perf` |
| throughput, occupancy 37 cycles | 1 request per cycle | 1.00 | `make test-top_throughput` |
| throughput, occupancy 64 cycles | 1 request per cycle | 0.954 | `make test-top_throughput` |
| throughput, occupancy 128 cycles | 64 / 128 = 0.50 | 0.468 (missed) | `make test-top_throughput` |
| one-bank stream | half rate | 0.50 | `make test-top_throughput` |
| storm, worst request completion | 4,000 cycles with acks within 200 | 502 cycles (one set), 594 cycles (one bank, retry queue full), PACE 8 | `make test-top_storm` |
| clock, ASAP7 slow corner | 360 MHz (2.78 ns) | met, worst setup slack +6 ps, hold +12.9 ps at the fast corner | `make synth` |
| size | | 659,714 cells, 271,256 um2, 137,213 flip-flops, 64 + 2 macros | `make synth` |

Throughput is met at 95% of min(1, 64 / occupancy). Figures are from seed 1
under Verilator. Layout (`make pnr`) has not been run.

## Known issues

- The drain, flush and commit sequence that applies a new mode is not built. A
  MODE write is not applied: MODE keeps reading the reset mode (region size 8,
  plain mapping, lazy merge on). The `top_modes` test fails for this reason and
  is listed in dv/known_issues.txt.
- Throughput above a tracker occupancy of 64 cycles is below 64 divided by the
  occupancy (0.468 requests per cycle at 128 cycles), because a lookup that
  finds no free tracker parks and a freed tracker waits about five cycles for it
  to re-issue through the pipeline. Two attempts were made (retiring in the
  CompAck cycle, which met the 64-cycle point, and holding new requests at S4,
  which was worse and was reverted). The `top_throughput` test is listed in
  dv/known_issues.txt.
- Recovery of uncorrectable ECC errors is not built. An uncorrectable way is
  treated as locked and never matches, so a block it tracked can get a second
  entry. ECC injection has no top-level test yet.
- The compression test, top-level reset tests, ECC injection at the top level
  and coverage are not built yet. Hostile traffic runs at 1% in `top_random`
  without the delayed-duplicate and misrouted cases beyond those of
  `top_directed`.
- A full 16-block region victim cannot be tested at the top level until a new
  mode can be applied (`top_races16` is listed in dv/known_issues.txt).
- A region victim accepts the owner's InvAck for a pending block whose BackInv
  has not been sent yet, so a hostile early acknowledgement can release a block
  that the owner still holds.
- A fold is dropped when its victim or target way was changed by one of the two
  previous decisions to the set, so the slice then evicts where it could fold.
- The directed test descriptions drawn from the Murphi models
  (dv/tests/cases/murphi_*.txt) are not yet implemented in the harness. The
  SymbiYosys proofs of the trackers (`make formal`, outside CI) are bounded at
  12 to 20 cycles except the acknowledgement screening, which is a full proof. The mutant table is drawn and
  committed, and no mutant has been run.
- Timing paths within 100 ps of the clock are listed in doc/timing.rst.
