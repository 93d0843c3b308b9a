# atacamite-slc

atacamite-slc is one slice of a memory-side system cache: 1 MiB in 1024 sets
of 16 ways with 64-byte lines, 32 MSHRs, 16 way-partitioned requester
classes and run-time replacement policies. Requests arrive on a 512-bit AXI4
subordinate port, misses and write-backs leave on a 256-bit AXI4 manager
port, and software configures the slice through APB4. The RTL is
Verilog-2005 and targets about 360 MHz on ASAP7.

The slice is at release 1.0. Every feature of its specification is built
and tested, the measured results below name the make target that measured
each, and its known issues hold no data corruption and no hang.

The repository also holds a second block, the snoop-filter home node
(`atc_hn`), which sits in front of a slice as the point of coherence for 16
caching cores with MESI caches and 16 non-caching requesters. Every feature of
its specification is built and tested, with the slice behind it in a test
as well. Its layout and equivalence checks are not done yet, and of its
units only the memory manager has proofs (see "Home node" below).

```
        s_axi (512b, class on AxUSER)   room bits              s_apb
                   |                       ^                     |
          +--------v---------+             |              +------v------+
          |   front end      |-------------+              |  registers  |--> irq
          | holding buffers, |<------ init/maint ---------|  counters   |
          | trackers, queues,|                            +-------------+
          |   arbiter        |<-----------+
          +--------+---------+            | woken replays
                   | one op a cycle       |
          +--------v---------+     +------+-------+
          |  tag pipeline    |---->| replay queue |
          |  S1 S2 S3, tags, |     |  8 entries   |
          |  replacement,    |     +--------------+
          |  learning        |<---->+-------------+
          +--------+---------+  S3  |  MSHR file  |<-----------+
                   | S3 bus         |  32 entries |<--+ copies |
          +--------v---------+      +------+------+   |        |
          |  data array      |             | fills    |        |
          | 4 banks, SECDED  |      +------v------+   |        |
          +--------+---------+----->| write-back  |---+        |
                   |                |  buffer     |     +------+------+
          +--------v---------+      +------+------+---->|   memory    |--> m_axi (256b)
          |   responses      |--> R, B in per-ID order  |   manager   |
          +------------------+                          +-------------+
```

## Features

| Feature | State |
|---|---|
| AXI4 subordinate, per-ID order, burst and slice-mismatch errors | built |
| Two-entry holding buffers with registered READY, per-class read and write tracker quotas, room outputs | built |
| Tag pipeline with same-set forwarding, way masks | built |
| LRU, SRRIP, BRRIP, DRRIP and PDP with per-class learning and a 16-slot reuse-distance sampler | built |
| MSHR file with merges, write merging into fills, class quotas | built |
| Replay queue of eight entries with per-reason wake-ups, per-line order, claims on both resources of a waiting miss, and at most four entries a class | built |
| Data array with SECDED, error injection, poison table | built |
| Write-back buffer with per-line order, a per-class cap, a maintenance partition and copies into MSHRs | built |
| Memory manager, out-of-order fills | built |
| APB register file, counters, error log, init sweep | built |
| Quiesce, policy change with state reset, maintenance commands | built |

The known issues are listed in `doc/known_issues.rst`. None of them is a
data corruption or a hang. They are performance beyond the specified load,
the scan target under DRRIP, which is missed for some orders of the working
set, proofs that are bounded rather than unbounded, and runs kept outside
CI.

## Using it

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and 128 KiB builds, and on the home node at `SET_W` 10 and 7 |
| `make test` | every top-level test of `dv/tests/list.txt` and of the home node's `dv/hn/tests/list.txt`, in Verilator and in the event simulator |
| `make test-slice`, `make test-hn` | the same for the slice or the home node alone |
| `make test-hn-slc` | the tests of `dv/hn_slc/tests/list.txt`, the home node in front of the slice, in both simulators (also part of `make test`) |
| `make test-long` | the slice's long runs of `dv/tests/long.txt` in both simulators, and the tests of `dv/tests/event_long.txt` in the event simulator (outside CI) |
| `make unit` | the unit testbenches of `dv/unit`, built and run in Verilator (outside CI) |
| `make elab` | elaboration checks for latches, loops and undriven or multiply driven nets, on the slice and the home node |
| `make coverage` | line and branch coverage of the slice and of the home node over their test lists, and each block's cover points (`make coverage-slice` and `make coverage-hn` for one block). It merges the data that `make test` left when that data is still current, and runs the lists otherwise |
| `make formal` | the SymbiYosys proofs of `dv/formal`, the home node's included |
| `make formal-hn` | the proofs of the home node's memory manager alone (also part of `make formal`) |
| `make formal-hn-long` | the full-size proof of the home node's memory manager and a bounded run of its port properties (outside CI) |
| `make mutants` | the drawn one-line faults of `dv/mutants/mutants.tsv`, each run against its test |
| `make model` | the two Murphi models of the ordering rules (outside CI) |
| `make synth` | synthesis of the full-size slice at the ASAP7 slow corner (outside CI) |
| `make synth-hn` | synthesis of the full-size home node at the ASAP7 slow corner (outside CI) |
| `make pnr` | layout of the 128 KiB build unit by unit, equivalence of each routed unit and the gate-level run (outside CI) |
| `make equiv`, `make gls` | the equivalence checks and the gate-level run on their own |

CI runs `bash .ci/run`, which calls `make lint`, `make test`, `make elab`,
`make coverage`, `make formal` and `make mutants`. The tools that run each
step, and their versions, are listed in `tools/README.rst`. In `make test`
the slice's `SET_W` 7 tests and the home node's `SET_W` 2 tests run in
Verilator on the coverage builds, so `make coverage` only checks and merges
their data in CI (Sign-off, Coverage).

## Home node

```
 s_req (requests, class)      m_snp (one multicast snoop a cycle)
      |                              ^
 +----v--------+   +-------------+   |   +-------------+
 |   intake    |-->|  tracker    |---+-->| snoop unit  |<-- s_srsp
 | hold buffer |   | 64 entries, |       | masks, data |
 +-------------+   | line queues |<------+-------------+
                   +--+-------+--+  done        |
              issue   |       ^  plan           v
                   +--v-------+--+        +-------------+
                   | filter pipe |------->|    BIB      |
                   | S1 S2 S3,   | evict  | 16 entries  |
                   | 2**SET_W x  |        +------+------+
                   | 16 ways, NRU|               |
                   +-------------+               v
   +-------------+   +-------------+      +-------------+
   | completion  |<--| data buffer |<---->|   memory    |--> m_axi (512b, to the slice)
   |    unit     |   | 80 lines    |      |   manager   |<-- room bits
   +------+------+   +-------------+      +-------------+
          v m_cmp, s_ack
```

The home node serializes the transactions of each line in arrival order,
looks requests up in an inclusive snoop filter one a cycle, snoops the
cores that need it, and reads and writes the slice through an AXI4 manager
port of the form a plain requester uses, so it also works in front of any
AXI4 memory. Its specification is `doc/hn_interface.rst`, its units are
described in `doc/hn_microarchitecture.rst`, and its registers for software
are in `sw/atc_hn_regs.h`.

| Feature | State |
|---|---|
| Seven requests (ReadShared, ReadUnique, Upgrade, ReadOnce, WriteUnique, WriteBack, Evict) and three snoops, with the decision table of the specification | built |
| Inclusive snoop filter (1024 sets of 16 ways at full size), NRU victims, same-set forwarding, SECDED per way with error injection | built |
| 64-entry tracker with per-line queues, parks and wake-ups; 16-entry back-invalidation buffer | built |
| Per-class tracker reserves and maxima with registered room bits, a holding buffer that lets other classes pass, per-class BIB quotas | built |
| One reservation that bounds every wait for a way or a BIB entry | built |
| Completions after every snoop response, CompAck, retire rules, request, slice and protocol errors logged without loss | built |
| Per-slot slice accesses issued by the slice's per-class room bits | built |
| APB registers: quotas, event counters, error log, ECC counts, injection, interrupt, status | built |
| Tests with the real slice behind the home node | done (`make test-hn-slc`) |
| Synthesis of the full-size home node | done |
| Line, branch and cover point coverage of the home node | done (`make coverage`) |
| Proofs of the memory manager's port rules | done (`make formal`) |
| Layout, equivalence, gate-level run and proofs of the other units | not done |

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles added to a ReadShared that needs no snoop (request to AR, plus R to completion) | at most 8 | 8 | `make test` (`hn_perf_latency`) |
| m_cmp busy, 20,000 cycles of ReadOnce and ReadShared of shared lines, slice at 20 cycles | at least 95% | 100.0% | `make test` (`hn_perf_cmp`) |
| Allocations a cycle with the filter full, holders answering 10 cycles after the snoop | at least 0.5 | 1.00 | `make test` (`hn_perf_alloc`) |
| Isolation: p99 of a protected class's ReadShared, s_req to m_cmp, beside a ReadUnique streamer that back-invalidates on every request | at most 36 cycles, as many completions as alone | 28 cycles with and without the streamer, 5,073 completions in both runs | `make test` (`hn_isolation`) |
| Wait of a request parked on a full BIB or a busy set while another class streams allocations | served at the first free or retire after it holds the reservation | served at the first BIB free, the first retire in its set, or the first free of its own class at its quota, 8 to 10 cycles after it | `make test` (`hn_bounded_wait.*`) |
| Setup slack at 2.78 ns, full size, ASAP7 slow corner, synthesis estimate | 0 ps or more | +51.5 ps (filter RAM read to the S3 hit flags; next, the same read to another hit flag at +76.4 ps) | `make synth-hn` |
| Worst setup slack before buffering, same run | | -369.1 ps (slice write room bits through the write slot pick to the AW address register) | `make synth-hn` |
| Cells and area, full size | | 378,702 cells (75,063 registers, 304 register file macros), 126,155 um2 (69,714 um2 of it macros) | `make synth-hn` |
| Home node RTL line and branch coverage over its test list (`SET_W` 2) | at least 90%, every cover point | 100.0% lines, 99.7% branches (732 of 732, 305 of 306), every cover point | `make coverage` |
| Formal proofs of the memory manager's port rules | pass | room bit at the first presentation, AR, AW and W held until taken, quiet in reset and during the sweep, each access presented and taken at most once, presented within `HN_TRK` + 1 cycles of room and a free port (`HN_SLOTS` + 1 for writes), W in AW order. Unbounded at 4 + 2 and 8 + 4 slots, and at full size outside CI | `make formal` (`make formal-hn`), `make formal-hn-long` |

The test figures were measured on the two-bit filter build (`SET_W` 2), in
Verilator and in the event simulator. As for the slice, the slack to quote
is the synthesis estimate, which adds the buffers, wires and clock tree that
layout will bring. The figure before buffering is far worse because wide
nets such as the room bits' fan-out carry no buffers yet. The home node is
synthesized against `syn/atc_hn.sdc`, which budgets its ports like the
slice's, at commit 4e7eb3b, whose home node RTL is the one released here. The Murphi models of the home node
(`make model`) pass, the pipeline model with the reservation; what each
leaves out is in `doc/models.rst`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | the slice's specification: ports, registers, behaviour and ordering |
| `doc/microarchitecture.rst` | the slice's units, pipeline and the signals between units |
| `doc/hn_interface.rst` | the home node's specification |
| `doc/hn_microarchitecture.rst` | the home node's units, pipeline and the signals between them |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/verification.rst` | the test plan |
| `doc/signoff.rst` | coverage, proofs, layout, equivalence and the gate-level run |
| `doc/mutants.rst` | the mutation testing and its table |
| `doc/models.rst` | the Murphi models |
| `doc/known_issues.rst` | failing tests, missing features and weaknesses |

The register maps for software are `sw/atc_slc_regs.h` and
`sw/atc_hn_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded read hit, AR handshake to R handshake | at most 10 cycles | 8 cycles | `make test` (`perf_latency`) |
| R channel busy, all-hit reads from four classes, 20,000 cycles | at least 95% | 100.00% | `make test` (`perf_throughput`) |
| DRRIP loop over 1.5 times a class's capacity, hits from pass 4 | at least 40% | 43.7% | `make test` (`repl_loop`) |
| The same loop under PDP, hits from pass 4 | none | 66.7% | `make test` (`repl_loop.pdp`) |
| Working set with a 4x scan, working set visited in set order, working-set hits, SRRIP / DRRIP | at least 85% | 87.5% / 87.3% | `make test` (`repl_scan.*`) |
| The same with the working set in a random order, fixed for every pass, DRRIP, 8-way mask, 128 KiB / full size | at least 85% | missed for some orders (listed): 81.9% to 87.5% over 40 orders, 12 below 85% / 78.2% to 87.5% over 20 orders, 11 below 85%; SRRIP 87.5% in every order | `make test` (`repl_scan.drrip_shuffled`, seed 4, 83.5%) and `make test-long`; the other orders are the same tests run with other seeds |
| Isolation at the specified protected load (a read every 3 cycles, through the room bits), p99 from ARVALID to R, LRU / DRRIP / PDP | at most 16 cycles, equal hit counts | 11 cycles behind a read streamer at MSHR maximum 16 or 30, 9 behind a full-line write streamer, equal hit counts | `make test` (`isolation.*_light`) |
| Isolation at twice that load (a read every 1.5 cycles) | beyond the specified load | reads wait up to 1,056 cycles for their room bit, p99 126 cycles behind the write streamer (listed) | `make test-long` (`isolation.*`) |
| Slice RTL line and branch coverage over its test list | at least 90% | 98.3% lines, 99.9% branches, 49 of 49 cover points | `make coverage` |
| Mutants (deliberate one-line faults, run on copies) | killed or proved equivalent, at most two waived | slice: 48 killed, 1 proved equivalent, 1 waived, of 50; home node: 24 killed, 1 proved equivalent, 1 waived, of 26 (4 rows gone with their lines) | `make mutants` |
| Formal proofs | pass | front-end order and holding buffer, write-back buffer order (unbounded and depth 9), R, B and class round-robin bounds, sweep handshake, port answers once and in per-ID order (bounded, depth 10 reads and 11 writes, narrowed sizes), a line in at most one way and one MSHR and no reserved victim (bounded, depth 14, and depth 10 with four ways) | `make formal` |
| Setup slack at 2.78 ns, full size, ASAP7 slow corner, synthesis estimate | 0 ps or more | +124.9 ps (MSHR quota reserve to `alloc_ok`; next, read tracker quota counts to their reserve sum at +136.5 ps) | `make synth` |
| Cells and area, full size | | 435,681 cells, 512,859 um2 | `make synth` |
| Layout of the 128 KiB build, unit by unit: every net routed, no router violation | all eleven units | all eleven units | `make pnr` |
| Worst slack of the routed units, slow corner (WC), setup / hold | 0 ps or more | +123.1 / +12.9 ps | `make pnr` |
| Worst slack of the routed units, fast corner (BC), setup / hold | 0 ps or more | +1032.1 / +13.3 ps | `make pnr` |
| Routed netlist equal to its RTL | every routed unit | 11 of 11 proved | `make pnr` (`make equiv`) |
| `smoke` on the synthesized 128 KiB slice from unknown state, control outputs known after reset | passes | passes, no unknown control output in 1,193 cycles | `make pnr` (`make gls`) |

`make synth`, `make synth-hn`, `make pnr`, `make unit`, `make test-long`,
`make formal-hn-long` and the Murphi models run outside CI.
The last `bash .ci/run` in a clean clone with an empty HOME passed at commit
7278d8f, limited to two cores (`taskset -c 0,1`), in 34 minutes. `make lint`
took half a minute, `make test` 22 minutes, `make coverage` 3 seconds (it
merged the data of `make test`), `make formal` 3.8 minutes and `make
mutants` 7.6. After that commit the documents that quote this run changed
(this paragraph, the known-issues entry on CI time and the coverage runs
named in the sign-off record), and two refactors with the same checks: the
test runner's and the coverage script's choice of tests by build, and the
log searches of `hn_retire_timing`. After them `make coverage-hn` (which
ran the home node's `SET_W` 2 list) and the home node list in the event
simulator passed, and the full script was not run again. With coverage still running the Verilator lists a
second time, the steps up to coverage took 28.8 minutes at 6e4f583, run one
by one on the same two cores. The slice's layout, equivalence and
gate-level figures are those of `make pnr` at commit c5dd64a, whose slice
RTL, constraints and layout settings are the ones that land; `make pnr` at
c02df3c found them up to date and passed the gate-level run again. `make synth` ran at c5dd64a and
`make synth-hn` at 4e7eb3b, whose home node RTL is the one that lands. The
command lines and results of each run are in `tools/logs`. The synthesis
slack is the tool's estimate including the buffers, wires and clock tree that
layout will add; before that repair the worst slack is -700 ps, because
wide nets carry no buffers yet. The 128 KiB build is laid out unit by unit
from one config and SDC, because the whole slice did not route, and the
wiring between units is not laid out (see `doc/signoff.rst`). The full-size
slice is synthesized and timed but not laid out. The isolation miss at the
heavier load is a capacity limit that the specification states: the
protected reads and the streamer's lookups and installs together ask for
more than one lookup a cycle.
