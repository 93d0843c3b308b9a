Verification plan
=================

The top-level testbench ``tb_slc`` drives one ``atc_slc`` from models of the
devices around it and checks what comes out against the reference model and
the scoreboard of ``atc_ref_pkg``. Every expected value comes from the model
or from the Interface specification, never from the RTL. The tests and the
model were written from the Interface specification alone.

Testbench
---------

All pins of the slice go through one interface, ``atc_slc_if``. A single
clock loop in ``atc_env`` samples every pin on the rising edge and drives
the next values with non-blocking assignments, in a fixed order: lookup
trace, requester, memory controller, APB. The tests themselves run on the
falling edge and only queue work for the models and wait for it, so the
test thread and the models never race.

=====================  ======================================================
Component              What it does
=====================  ======================================================
Requester              Drives AR, AW and W with random gaps, random IDs,
                       partial strobes and random ARSIZE, ARBURST, cache,
                       protection and QoS fields, which the slice must
                       ignore. RREADY and BREADY follow a programmable duty
                       cycle. W may be offered before its AW. Responses are
                       matched to the oldest request of their ID. By
                       default it presents requests in the order they were
                       sent and ignores the room outputs (see below for the
                       interconnect mode).
Memory controller      Answers fetches out of order after 20 to 200 cycles
                       (or a fixed latency), may interleave beats of
                       different IDs, and applies write-backs to the model's
                       memory image. It can answer chosen lines with SLVERR
                       on a fetch or on a write-back, and can hold every B
                       (B-stall mode), or the fill or the B of chosen
                       lines until the test lets them go.
APB driver             Plain setup and access phases, back to back.
Lookup trace monitor   Reads ``s3_*`` inside the DUT by hierarchical
                       reference, passes every event to the scoreboard and,
                       in exact mode, compares it with the model.
Watchdog               Fails the test when no R, B or APB transfer completes
                       for 20,000 cycles (``+WATCHDOG=N``).
=====================  ======================================================

In interconnect mode the requester behaves like an interconnect that
honours ``s_axi_arroom`` and ``s_axi_awroom``. It keeps one queue per class
and channel, and one time unit after each rising edge, once the room bits of
the new cycle are out, it presents the next class in round-robin order whose
room bit is high. A presented request is held until its handshake, as AXI
requires, and W beats follow in AW order. The requester counts the trackers
each class holds (from its accepted requests until their last R beat or
their B) and, since no request then waits in the holding buffer, predicts
every room bit of the next cycle from the quota rule of the specification.
A bit that the rule clears must be low. A bit that it sets must be high
unless READY is low, and while READY is low every bit must be low. The
check pauses for three cycles after a quota write. Latency is measured
from the first cycle a request's VALID is seen by the slice, so a stall at
ARREADY counts and time spent in the class queue does not. The tests print
the class-queue time separately.

In exact mode one requester waits for each response before it sends the
next request. Every completed lookup of a read or write (trace kind other
than 5) is then compared with ``atc_ref_model``: the kind, the way, whether
a line was evicted, and the evicted line and its dirty bit. The read data
must equal the model's line. The model's predictions are also counted per
class, and at the end of the test the HIT, MISS, BYPASS and EVICT registers
of all 16 classes must match those counts.

With many requesters the scoreboard checks the data of every read under the
ordering rule, per-ID order on R and B, one response per request, error
responses, and that every allocation stays in its class's way mask and never
duplicates a line. The memory controller serves data from the model's
memory image and writes every downstream write into both the model and the
scoreboard, and a difference between their images is an error.

Checks made on every cycle, in every test:

* While ``rst_n`` is low, ARREADY, AWREADY, WREADY, RVALID, BVALID, the
  downstream ARVALID, AWVALID and WVALID, PREADY and ``irq`` are low. At
  power-up this is checked from the second rising edge in reset on, because
  the state before the first edge is undefined. A reset in mid-traffic is
  checked from its first cycle.
* Upstream and downstream valid and ready signals are never unknown.
* A stalled R or B keeps its payload, and RLAST marks exactly the last beat.
* No W beat is accepted before its AW, and no B comes before the last W beat.
* PREADY is high in every access phase.
* ARREADY, AWREADY and the room bits change only at a rising edge. In
  interconnect mode the requests change one time unit after the edge, so a
  path from a request to READY or room shows up as a change off the edge.
* Downstream, every fetch and write-back has the form given in the Interface
  specification (length 1, size 5, INCR, cache 0b0011, a line of this slice),
  RREADY and BREADY are high whenever the memory offers data or a response,
  an ID is never reused while outstanding, a line is never written back while
  an older write-back of it has no B, and a line is never fetched while a
  write-back of it has no B.
* Inside the slice, a line is in at most one valid way of the tag row that
  S2 reads, that S3 decides on and that S3 writes, in at most one MSHR of
  the CAM, and never in a valid way and in an MSHR of the CAM at once (the
  MSHR whose install writes the row is left out in that cycle). An
  allocation or a full write never takes a way that an MSHR of the CAM
  reserves. The reserved ways are read from the MSHR entries, not from the
  pending mask that S3 corrects, so a fault in that correction is caught.
  The property module ``atc_lines_prop`` holds these rules and is bound
  into the slice. An MSHR leaves the CAM when its install passes S3 but
  stays valid until its waiting reads are copied, and by then the same line
  may have missed again into a second MSHR, so the rule counts the CAM and
  not every valid MSHR. The Sign-off document (Formal, Lines in ways and
  MSHRs) gives the bounded proof of the same rules.

Tests
-----

Each test is selected with ``+TEST=name`` and ends with ``TEST name PASSED``
or ``TEST name FAILED (n errors)`` and a non-zero exit. Text after a dot in
the name only labels a variant, so ``random_multi.few_ids`` runs
``random_multi`` with the plusargs of its line in ``dv/tests/list.txt``.
The tests start from a random slice ID and a random reset length, and rely on
no initial value inside the slice.

CI runs the tests of ``dv/tests/list.txt`` through ``make test`` in
Verilator, and all of them but the 29 of ``dv/tests/event_long.txt`` in the
event simulator. The ``SET_W`` 7 tests run in Verilator on the coverage
build, whose data ``make coverage`` then merges. ``make test-long`` runs those 29 in the event simulator. The mutants take their tests from that list too.
The long runs are in ``dv/tests/long.txt`` and run only with ``make
test-long``: the full-size exact runs, the PDP loops over 24 and 40 lines,
and the isolation variants at twice the specified load. Every feature they
check is also checked by a test that CI runs, and the known issues list each
with its reason (Run outside CI). ``make test`` also runs the home node's
list, and ``make test-slice`` runs the slice's list alone.

==================  =========================================================
Test                What it checks
==================  =========================================================
smoke               Exact mode. A miss, a hit, a partial-write hit, a hit by
                    another class, a full-write miss, a partial-write miss
                    and their read-backs. Exactly 7 R and 5 B must arrive,
                    and the counters must match the model.
lru_exact           Exact mode, a few thousand random reads, partial writes
                    and full writes over three sets and 24 tags, four
                    classes whose way masks are set over APB and changed
                    every 500 requests (sometimes to zero, so misses
                    bypass). Memory is out of order, R and B see
                    backpressure. At least one dirty write-back must occur.
                    Counters are compared at the end.
random_multi        Up to 48 requests in flight, random IDs and classes,
                    partial and zero strobes, 2 % bursts and slice
                    mismatches, random backpressure on every channel. After
                    a drain, STATUS.IDLE must rise, every touched line is
                    read back and checked by the scoreboard, and each
                    class's HIT + MISS must equal its requests that reached
                    the cache.
errors              Bursts of several lengths (SLVERR, ARLEN + 1 beats, one
                    B after all W beats, no lookup, no fetch), slice
                    mismatch (DECERR, nothing changes), a write without
                    strobes, a fill answered SLVERR (the read fails and a
                    later read fetches again and gets memory's data), a
                    partial write whose fill fails (SLVERR and not applied),
                    injected single-bit error (correct data, ECC_CORR counts
                    each read), injected double-bit error (SLVERR,
                    ECC_UNCORR, ERR_ADDR), a write-back answered SLVERR
                    (WB_ERR), and IRQ_STATUS, IRQ_MASK and ``irq``.
reset_mid           Three rounds of reset under random traffic. The first
                    resets with all 32 fetches outstanding (16 classes
                    missing, memory latency 400). After each reset a request
                    is presented during the sweep while STATUS is polled: no
                    upstream ready may rise before STATUS.READY, the sweep
                    must take between one and about one cycle per set, and
                    the request must complete as the reset model predicts.
                    An exact-mode sequence and a counter check follow.
reset_short         Resets of one, two and three cycles under random traffic
                    with reads, writes and fetches open. A read or write is
                    valid from the first cycle after each reset and checked
                    as in reset_mid, then 150 exact-mode requests and a
                    counter check follow.
regs                Every register's reset value, ID during the sweep, a
                    register write during the sweep, read-write fields,
                    counters and error counts cleared by a write, read-only
                    registers, IRQ_STATUS write-one-to-clear, partial PSTRB,
                    the MSHR_QUOTA rules, the WB_CAP range, refused POLICY
                    values with and without QUIESCE, and undefined
                    addresses. At the end the registers must still hold
                    their values.
perf_latency        Exact mode. For 16 lines, a miss and then an unloaded
                    hit. The AR-to-R handshake latency of the hits is
                    printed and must be at most 10 cycles.
perf_throughput     512 lines are preloaded (at most 8 per set), then reads
                    from four classes at random lines are offered every
                    cycle with RREADY high. Over 20,000 cycles the R channel
                    must be busy at least 95 % of the cycles and every
                    lookup in the window must be a hit.
==================  =========================================================

The variants in the list set these plusargs:

=================  =========================================================
Plusarg            Meaning
=================  =========================================================
``+OPS``           Requests in the random phase
``+SETS``          Sets the random addresses are drawn from
``+TAGS``          Tags the random addresses are drawn from
``+CLASSES``       Classes used by ``random_multi``
``+IDS``           Distinct IDs used by ``random_multi``
``+OUTSTANDING``   Requests in flight at most
``+MAXQ``          MSHR_QUOTA MAX of the classes used (RESERVE 1)
``+WB_CAP``        WB_CAP value
``+BSTALL``        Hold every downstream B now and then for 300 to 2,000 cycles
``+ZERO_MASK``     Give the first class a zero way mask
``+MASKS``         0 keeps every way mask at its reset value
``+BP``            RREADY and BREADY duty cycle in percent (default 60)
``+ERR_PCT``       Percentage of bursts and slice mismatches (default 2)
``+ROOM``          1 selects the interconnect mode of the requester
``+RDMAX``         RD_QUOTA MAX of the classes used (RESERVE 1)
``+WRMAX``         WR_QUOTA MAX of the classes used (RESERVE 1)
``+POLICY``        Replacement policy of the isolation and policy tests
``+SMAX``          MSHR_QUOTA MAX of the isolation streamer (default 16)
``+WRITES``        1 makes the isolation streamer send full-line writes
``+PGAP_MIN``      Fewest cycles between protected reads (default 2)
``+PGAP_MAX``      Most cycles between protected reads (default 4)
``+PREADS``        Protected reads per phase (default 2000)
``+ROUNDS``        Rounds of a directed test
``+LIMIT_FIRST``   1 makes the ``replay_room_*`` tests free a limit entry
                   before the waiting request's own limit
``+SEED``          Random seed
``+WATCHDOG``      Watchdog limit in cycles
``+VERBOSE``       Log every request, response, lookup and memory transfer
=================  =========================================================

Coverage of the requirements
----------------------------

===========================================  =================================
Requirement or review row                    Tests
===========================================  =================================
Hit throughput and latency (Targets)         perf_throughput, perf_latency
Exact prediction with one requester          smoke, lru_exact, reset_mid
Data, per-ID order and per-class allocation  random_multi and its variants
with many requesters
Every read returns the latest write          lru_exact, random_multi
A line in at most one way and one MSHR, no   lru_exact (exact victims),
pending victim, no allocation outside the    random_multi (scoreboard),
mask                                         ``atc_lines_prop`` in every
                                             test, ``formal.lines.*``
Zero way mask                                lru_exact, random_multi.bstall
Read of a dirty line in the write-back       wbb_copy_poll, corner_wbb_read,
buffer while memory stalls                   random_multi.bstall,
                                             random_multi.single_id
Reset with all MSHRs busy, reset in          reset_mid
mid-traffic, access right after reset
Errors and interrupts                        errors, poison_evict,
                                             poison_wb_error,
                                             poison_table_full, poison_clean
Design review row 6 (poisoned write-backs)   poison_evict, poison_wb_error,
                                             poison_table_full, poison_clean
Registers                                    regs
Design review row 1 (single-ID stream,       random_multi.single_id,
small quota, full write-back buffer)         random_multi.tight_quota
Design review rows 2 and 3 (back-to-back     random_multi.hot_lines
partial writes to one line and one bank)
Design review row 8 (refused quota writes,   regs, regs_limits,
a held class released)                       replay_class_held,
                                             random_multi.tight_quota
Design review rows 9, 12, 13 and 16          wbb_copy_poll, wbb_clean_cap1,
                                             replay_release_park,
                                             room_ready_registered
Second review case 5 (hits beside a class    room_hits_beside_misses,
that fills the trackers)                     room_tracker_quota
Replacement targets, and PDP's loop figure   repl_loop, repl_loop.pdp,
                                             repl_scan.*
Design review row 4 (PDP ageing draws)       policy_exact.pdp, pdp_loop.*
Design review row 5 (back-to-back sampled    pdp_b2b, tb_learn
accesses)
Design review row 14 (histories cleared      pdp_switch, policy_exact.pdp
after reset and at a state reset)            (random initial state, 128 KiB),
                                             tb_learn
Design review row 15 (maintenance            maint_partition
partition of the write-back buffer)
===========================================  =================================

Further tests
-------------

Three more groups of tests run in the same testbench and take their expected
values from the same model and scoreboard. Each is a class that extends the
one before, so a test name it does not know falls through to the earlier
dispatch.

================================  ============================================
Test                              What it checks
================================  ============================================
policy_exact.*                    Exact prediction of every lookup, victim,
                                  bypass and read under SRRIP, BRRIP, DRRIP
                                  and PDP, with PSEL movement, BRRIP draws and
                                  at least two PD changes seen, and the
                                  counters compared at the end
repl_loop                         DRRIP, a loop over 1.5 times a class's
                                  capacity; hits from the fourth pass on must
                                  reach 40 %
repl_loop.pdp                     The same loop under PDP with EPOCH 1024
                                  and ten passes. The hit rate is printed
                                  beside the DRRIP figure and has no target.
                                  The scoreboard checks every hit and bypass,
                                  the learned PD must be the loop's 12 lines
                                  per set, and PDP_PD must read it
pdp_switch                        Design review row 14, exact mode: LRU to
                                  PDP, then PDP to LRU to PDP, with the
                                  histories of the old mode filled first
pdp_loop.*                        Exact mode: a class loops over 12, 24 or 40
                                  lines of every set until it has learned PD
                                  equal to the loop length, then two more
                                  passes of steady state
pdp_b2b                           Design review row 5: reads of one sampled
                                  set in consecutive cycles by one class and
                                  by two, PD checked against the scoreboard
repl_scan.*                       SRRIP and DRRIP, a working set of half the
                                  capacity interleaved with a scan of four
                                  times it; working-set hits must reach 85 %.
                                  The ``_shuffled`` variants read the working
                                  set in a random order (see Working set and
                                  scan)
isolation.*                       A streaming class at its MSHR maximum (16,
                                  or 30 in ``_max30``) or a full-line write
                                  streamer (``_writes``), unthrottled in
                                  interconnect mode, against another class's
                                  read hits, which that class presents
                                  through its room bit with a read tracker
                                  reserve of 8. The p99 latency from ARVALID
                                  to R must be at most 16 cycles and the hit
                                  count must equal the one measured alone,
                                  and the streamer must reach its MSHR
                                  maximum. The ``_light`` variants offer the
                                  load of the Performance section (gaps of 2
                                  to 4 cycles), the others gaps of 0 to 3
rv1_single_id_quota               Design review row 1, exactly
rv2_partial_burst                 Design review row 2: partial writes one to
                                  three cycles apart, and an eviction right
                                  behind them
rv3_bank_writes                   Design review row 3: a long run of partial
                                  writes to one bank
corner_*                          The corner cases of the requirements: every
                                  eligible way pending, a hit next to a fill,
                                  polling a line held in the write-back
                                  buffer, a zero way mask, reset with every
                                  MSHR busy
second_review_*                   Second review cases 1 and 3
maint_setway, maint_range         Clean, invalidate and both, by set and way
                                  and by range alongside traffic, checked
                                  against memory when done is reported
maint_done_wb                     Design review row 7 and second review case
                                  4: done waits for the write-backs' B
mode_change, quiesce              The policy change under quiesce with its
                                  state reset, and quiesce under traffic
counters_random                   The counter registers against the
                                  scoreboard in all five modes
reset_mid_maint                   Reset during a range command and during a
                                  state reset, then an access in the first
                                  cycle the ports accept
maint_partition                   Design review row 15: class 0 and another
                                  class keep their dirty evictions moving
                                  beside a range clean, and the clean
                                  completes
================================  ============================================

The tests of class room, the replay queue and the write-back buffer copy
extend the maintenance tests in the same way. The bounds they use come from
the specification: a request presented with its room bit high is accepted
in that cycle, the interconnect model can cost one more cycle of
round-robin, and hit latency is held to the 16 cycles of the isolation
target.

================================  ============================================
Test                              What it checks
================================  ============================================
regs_limits                       Reset values of WB_CAP, WB_MAINT, RD_QUOTA,
                                  WR_QUOTA and PDP_PD, PDP_PD read-only, and
                                  the refused writes of the buffer split and
                                  of both tracker quotas (MAX zero or above
                                  the tracker count, RESERVE above MAX,
                                  reserve sums one above 63 or 31), each
                                  leaving the register unchanged
room_tracker_quota                Interconnect mode. A read quota of MAX 5
                                  and a write quota of MAX 3 are reached
                                  exactly and never passed, a lowered MAX
                                  takes nothing away, a filler class holds
                                  exactly the 58 trackers that a reserve of 6
                                  leaves, and the reserved class is then
                                  accepted one read a cycle
room_hits_beside_misses           Second review case 5: a class at MSHR
                                  maximum 8 keeps at least 40 reads in
                                  flight, and another class's 300 hits are
                                  accepted within one cycle of round-robin,
                                  all hit, with p99 latency at most 16 cycles
room_ignored                      The example of the specification with a
                                  requester that ignores the room bits: a
                                  ninth read of a class at RD_QUOTA MAX 8, a
                                  hit of another class that completes first,
                                  a third request taken into the buffer and a
                                  fourth held at ARREADY until a read of the
                                  full class completes (at most 4 cycles
                                  later)
room_ready_registered             Design review row 16: with one class at its
                                  tracker MAX, AR and AW requests of every
                                  class appear and change between edges
                                  (never at an edge), and READY and room must
                                  hold their values through the cycle. Then
                                  two more requests of that class fill each
                                  holding buffer, READY must be low, and the
                                  same changes must leave it low
replay_hits_pass                  Hits of a class that waits for an MSHR (MAX
                                  2, memory latency 600) complete before the
                                  waiting miss, which completes exactly one
                                  lookup
replay_line_order                 Five requests of five classes wait for one
                                  line behind an MSHR wait and complete their
                                  lookups in acceptance order
replay_class_held                 Design review row 8: a class at MSHR MAX 1
                                  with four parked misses and two more held
                                  back, while another class's hits and misses
                                  complete in time; the held misses then
                                  complete one by one in order
replay_release_park               Design review row 13: buffer cap 1 and MSHR
                                  MAX 1 with single-way masks and short
                                  memory latencies, so parks and releases
                                  meet; a watchdog of 3000 cycles catches a
                                  lost wake-up
replay_dual_claim                 A class at MSHR MAX 2 and WB_CAP 1 with a
                                  one-way mask copies lines: reads that evict
                                  clean lines and full-line writes that evict
                                  dirty ones, with memory latency 150 to 250
                                  cycles. Three times during the copy a read
                                  whose victim is dirty (it needs an MSHR and
                                  a buffer entry) is sent. It must be
                                  answered within (max(W, R/2 rounded up) + 1)
                                  x 300 + 10 cycles of its acceptance, where R
                                  and W are the older reads and writes of the
                                  class still open, which lets every older
                                  request hold its resource for one memory
                                  latency plus 50 cycles. While it waits no
                                  later request of the class may take an MSHR
                                  or the buffer entry (trace), and none may be
                                  answered more than 132 cycles before it
                                  (ports, the latency spread plus 32)
replay_class_share                A class at MSHR MAX 2 keeps 16 reads open,
                                  two to each new line, at a fixed memory
                                  latency of 200 cycles. Another class with
                                  way mask 0 parks four reads behind a
                                  bypassed partial write whose B memory
                                  holds, the four entries the streamer must
                                  leave, and then sends 16 hits one every
                                  three or four cycles. Every hit must be
                                  answered within the 16 cycles of the
                                  isolation target, whose load this is, and
                                  the parked reads only after the B. The
                                  ``.one_waiter`` variant parks one read
wbb_copy_poll                     Design review row 9, exact mode: polls of an
                                  evicted dirty line while memory holds its B
                                  are predicted by the model and answered
                                  without a fetch of the line
wbb_clean_cap1                    Design review row 12: with WB_CAP and
                                  WB_MAINT at 1, a cleaned line read back to
                                  back, a second clean completes and a dirty
                                  eviction of the reading class proceeds
random_multi.room*                Random traffic on few sets and lines with
                                  small tracker, MSHR and buffer quotas and
                                  memory holding B, in interconnect mode and
                                  with the room bits ignored
replay_room_mshr                  A read R1 waits for a buffer entry that
                                  holds only a bypassed write, and a read R2
                                  and a write W2 of another class wait behind
                                  it. Four classes at MSHR maximum 1 fill the
                                  four limit entries, so when the entry gets
                                  its B, R1 finds its own class at maximum 1
                                  with the limit part full. R1 must keep its
                                  entry, counted as a fifth limit entry: R1,
                                  R2 and W2 complete their lookups
                                  in that order, R1 and R2 return the line
                                  without W2's bytes (their bypass MSHR keeps
                                  W2 from merging), and they complete while
                                  three limit classes and a fifth class at
                                  its maximum stay held. R1's class is
                                  released first, and its freed MSHR must go
                                  to R1 within 2,000 cycles, not to a newer
                                  miss of the class. A further class's hits
                                  (at most 16 cycles) and misses complete
                                  throughout
replay_room_mshr.limit_first      The same, with a limit entry freed first:
                                  R1 must still wait for its own class, and
                                  complete once that frees
replay_room_wb_cap                The same at WB_CAP 1, with bypassed writes
                                  as the limit requests and R1 a bypassed
                                  write, whose bytes R2 must return
replay_room_wb_cap.limit_first    The write-back cap case with a limit entry
                                  freed first
================================  ============================================

PDP learning
~~~~~~~~~~~~

The model keeps the sampler as the Interface specification describes it
(section PDP): per sampled set and class a count and 16 slots of a valid
bit, a 12-bit partial tag and a count, one access in four written into slot
``n'[5:2]``, and the matching slot written last taken as the reuse. Its own
self-test (``dv/model/test_ref_model.sv``) drives the sampler directly with
cases whose results follow from the rules by hand: counts that are not
multiples of 4 are not written, a reuse invalidates its slot, distance 64 is
seen and 65 is not, tags equal in their low 12 bits alias, and a loop over
L lines gives (N - L) / 4 reuses in bin L - 1 after N accesses for L of 1, 5,
12, 40, 64 and 65.

At the top level a test reads ``PDP_PD[c]`` of all 16 classes and compares
each with the model (exact runs) or with the scoreboard, which keeps its own
sampler in trace order. The learned values follow from the stimulus, and
the tests also check that the model reached them, so a test whose stimulus
stops teaching what it should fails as well:

* ``pdp_switch``: class c reads 24 lines of a sampled set in the old mode.
  After the switch it reads those 24 lines once and then new lines up to the
  end of epoch 0. The model sees no reuse there and keeps PD 16 at the end of
  epoch 1, while a history kept across the switch would add reuses and
  change it. Epoch 1 loops over 12 lines, so the PD is 12 after epoch 2.
  The second round fills the PDP histories before leaving PDP for LRU.
* ``pdp_loop``: the loop reads the L lines tag by tag over all sets, so each
  set sees every reuse at distance L and the PD must become L. The PD of
  epoch 0 applies after 2 * EPOCH sampled accesses, which takes
  2048 / (32 L) passes rounded up at EPOCH 1024. Every lookup of the two
  steady-state passes after that is checked against the model, and their
  hit rate is printed.
* ``pdp_b2b``: 1024 reads per class and chunk, in bursts of one to four per
  class, up to 32 in flight and every cycle offered. The loop length of each
  class changes from chunk to chunk (8, 2, 5, 8, 3 and 6 lines). At least
  500 pairs of lookups of the sampled set in consecutive cycles must occur
  for one class and for two classes, and the learned PD must take at least
  three values.

The loop figures below come from the list's seeds at SET_W 7, measured by
``make test`` on the integrated RTL with the 16-slot sampler. The 24 and 40
line loops now run in ``make test-long``. In the
``repl_loop`` runs every lookup matched the scoreboard, and in the
``pdp_loop`` runs every lookup matched the model and ``PDP_PD`` read the
loop length.

==================  ========================================  ===============
Test                Loop                                      Hits
==================  ========================================  ===============
repl_loop           DRRIP, 1.5 times 8 ways, from pass 4      43.7 %
repl_loop.pdp       PDP, 1.5 times 8 ways, from pass 4        66.7 %
pdp_loop.lines12    PDP, 12 lines per set, 16 ways            100 %
pdp_loop.lines24    PDP, 24 lines per set, 16 ways            23.3 %
pdp_loop.lines40    PDP, 40 lines per set, 16 ways            7.6 %
==================  ========================================  ===============

The ``pdp_loop`` figures cover the two passes after the PD was learned. At
24 and 40 lines a protected line loses a step with probability
floor(4096 / PD) / 256 per access, so it stays protected for about 22.6 and
37.6 of its class's accesses on average, fewer than the PD of 24 and 40.
Most lines are then unprotected, and replaced, just before their reuse.

The learning unit has its own testbench (``dv/unit/learn/tb_learn.sv``, run
by ``make unit``), which keeps a reference of PSEL, the draws, the sampler
and the PD, and compares every output every cycle. Each clear and reset is
followed by 600 quiet cycles, because the 512 histories are cleared one a
cycle and no lookup arrives meanwhile. PD and the ageing output are compared
in PDP mode only, since learning in other modes is not specified. Besides
random traffic with aliased partial tags it runs two fixed cases:

* A walk over every bin: one epoch of a loop over d lines for d from 1 to
  64, so that each PD from 1 to 64 is applied in turn.
* Exact coverage: a period of eight accesses whose two sampled lines are
  reused at distances 1 and 3, so from epoch 1 on half the reuses are at 1
  and COVER 8 is met exactly there, giving PD 1.

Working set and scan
~~~~~~~~~~~~~~~~~~~~

``repl_scan`` gives one class a working set of half its capacity, the same
number of lines in every set, and reads one working-set line between every
two lines of a scan of four times the capacity. The scan lines are new and
go in set order, so the working set is read eight times. Every working-set
access counts, the loads of the first pass included, so 87.5 % is the most
any policy can reach.

The plain variants read the working set in set order, in step with the
scan, with up to 16 reads in flight, and the scoreboard checks every lookup.
The ``_shuffled`` variants read it in a random order drawn from ``+SEED``,
the same order on every pass. They run in exact mode with one read in flight
and memory answering after 20 cycles, so every lookup must match the model,
and the design's working-set hits must equal the model's. The order and the
class come from a generator in the test rather than from the simulator's
random numbers, because the class also seeds the BRRIP draws, and this way a
seed gives the same run in both simulators. The test prints its hit rate
and, under DRRIP, how often ``PSEL[c]`` was at 512 or above after a
working-set access, the range of ``PSEL[c]`` after the first pass, and how
the working-set misses after the first pass split between leader and
follower sets.

We ran the test over the seeds below, one run per seed, at 128 KiB seeds 1
to 20 in Verilator and the rest in the event simulator, at full size mostly
in the event simulator. Every lookup of every run matched the model, and
the runs made in both simulators gave the same counts. The set-order rows
are ``repl_scan.srrip`` and ``repl_scan.drrip``.

=========  ====  ======  =========  =======  =======  =======  ==========
Build      Ways  Policy  Seeds      Mean     Min      Max      Below 85 %
=========  ====  ======  =========  =======  =======  =======  ==========
128 KiB    8     SRRIP   set order  87.5 %                     none
128 KiB    8     DRRIP   set order  87.3 %                     none
128 KiB    8     SRRIP   1 to 10    87.50 %  87.50 %  87.50 %  none
128 KiB    8     DRRIP   1 to 40    85.60 %  81.93 %  87.50 %  12 of 40
128 KiB    16    SRRIP   1 to 3     87.50 %  87.50 %  87.50 %  none
128 KiB    16    DRRIP   1 to 20    85.46 %  82.06 %  87.15 %  7 of 20
Full size  8     SRRIP   1 to 5     87.50 %  87.50 %  87.50 %  none
Full size  8     DRRIP   1 to 20    84.41 %  78.18 %  87.47 %  11 of 20
Full size  16    DRRIP   1 to 10    83.67 %  78.77 %  86.82 %  6 of 10
=========  ====  ======  =========  =======  =======  =======  ==========

The DRRIP runs below 85 % had these seeds:

* 128 KiB, 8 ways: 4, 9, 13 (the lowest), 16, 18, 20, 21, 22, 27, 31, 37
  and 39
* 128 KiB, 16 ways: 1, 7, 8, 12, 14 (the lowest), 15 and 19
* Full size, 8 ways: 1, 2, 5 (the lowest), 7, 8, 9, 10, 12, 13, 15 and 17.
  Seeds 1, 9 and 12 reach 84.97 % to 84.99 %
* Full size, 16 ways: 1, 4 (the lowest), 5, 7, 9 and 10

SRRIP reaches 87.5 % in every order. DRRIP misses the target in about a
third of the orders at 128 KiB and in about half at full size. In the first
pass every miss is a cold fill, and each set takes exactly as many lines as
the class has ways, so the two kinds of leader add and subtract the same
count and ``PSEL[c]`` ends the pass at 512. Within the pass it moves
either way with the order, and the followers insert partly as SRRIP
and partly as BRRIP. After the first pass the leader sets hardly miss on the
working set (15 misses at most in any run), their scan misses cancel, and
``PSEL[c]`` stayed between 496 and 513 in every run. A follower that lost
working-set lines early refills them at RRPV 3 whenever the selector is at
512 or above. Under BRRIP the new line goes into the lowest way at RRPV 3,
which is the way the next miss of the set evicts, and the scan brings
several new lines to each set between two reuses, so the line is usually
gone again before it is read. The order is the same on every pass, so the
same lines are lost each time. With seed 5 at full size the leader sets miss
no working-set line after the first pass, ``PSEL[c]`` stays between 511 and
513, and the followers miss 3,055 working-set reads over the last seven
passes, about 10.7 % of the working set per pass.

Maintenance partition
~~~~~~~~~~~~~~~~~~~~~

In ``maint_partition`` a third class fills eight ways of every set with
dirty lines of consecutive addresses. Class 0 and one other class each own
four ways and stream full-line write misses to new lines, so once their ways
are full every lookup evicts a dirty line and takes a write-back buffer
entry under ``WB_CAP``. Memory answers write-backs after a fixed 100 cycles.
The dirty evictions of each streamer are counted over 6,000 cycles without
maintenance and over 6,000 cycles while a range clean of the third class's
lines runs. A clean takes only the ``WB_MAINT`` entries, so the streamers
keep their own, and maintenance takes at most one lookup slot in eight.
Each streamer must therefore reach at least 7/8 of its count without the
clean. The clean must also write back at least 20 lines in the window, still
be busy at its end, and complete, with the streamers still running, within
four times the ``lines * 100 / WB_MAINT`` cycles that its entries alone
need. Memory must hold every cleaned line when done is reported, and the
test checks the reset values of ``WB_CAP`` (7) and ``WB_MAINT`` (2).

Poisoned lines
~~~~~~~~~~~~~~

The poison tests cover the containment rules of the Interface specification
(section Errors). They run without the scoreboard, because the model does
not know about injected errors, and every expected response, data word,
register value and table entry comes from those rules. A class with a
single-way mask makes each victim predictable, and a full-line write of a
second line in the set evicts the line under test. Memory answers each B
within 200 cycles unless the test holds it. The tests extend the room tests
in the same way as the groups above.

==================  =========================================================
Test                What it checks
==================  =========================================================
poison_evict        A dirty line with a double-bit error (injected on a
                    full-line write) is evicted while memory holds every B.
                    The eviction completes with OKAY, the write-back carries
                    the line with bits 0 and 1 of the bad word flipped, the
                    line takes entry 0 and ``ECC_UNCORR`` counts the victim
                    read. Three reads of the line while its B is held miss,
                    are not fetched and get SLVERR. After the B, two reads
                    fetch the line and get SLVERR, a partial write gets
                    SLVERR and the entry stays. A full-line write then frees
                    the entry, and the line reads back with OKAY from the
                    cache and, after another eviction, from memory. A second
                    bad line is rewritten while its write-back still waits
                    for the B, and must read back with OKAY before and after
                    that B and from memory.
poison_wb_error     A write-back answered SLVERR sets ``IRQ_STATUS.WB_ERR``
                    and lists its line. The testbench then puts the old line
                    back into the memory model, as a memory that dropped the
                    write would hold it. Reads by two classes and a partial
                    write get SLVERR. Memory then answers one fill of the
                    line SLVERR and a later one DECERR. Each read gets
                    SLVERR, sets ``FILL_ERR`` and leaves the line in
                    ``ERR_ADDR``, and the entry stays. Once ``POISON_CLEAR``
                    frees the entry, reads return the old line with OKAY.
poison_table_full   Eleven lines are poisoned one at a time. Lines 0 and 7
                    carry a bad word and also get SLVERR on their write-back,
                    so each is reported twice and must still take one entry.
                    Lines 0 to 7 fill entries 0 to 7 in order with
                    ``POISON_LOST`` at zero. Line 8 (write-back error) and
                    line 9 (bad word) find the table full, and each adds one
                    to ``POISON_LOST`` and sets ``IRQ_STATUS.POISON_LOST``
                    with the table unchanged. Entry 3 is then cleared, its
                    line reads memory's copy with OKAY, and line 10 takes
                    entry 3. Listed lines still get SLVERR, ``irq`` follows
                    the mask, and a write clears ``POISON_LOST``.
poison_clean        A dirty line with a double-bit error is cleaned by a
                    range command (without invalidate). It is written back
                    once, with the bad word, and stays valid: two reads hit,
                    fetch nothing, get SLVERR and count in ``ECC_UNCORR``. A
                    partial write into the bad word gets SLVERR. A full-line
                    write then replaces the line, no entry lists it, and it
                    reads back with OKAY from the cache and from memory. A
                    second line is cleaned while memory answers its
                    write-back SLVERR. The line must be listed. After a
                    full-line write of its set has evicted it, a read
                    fetches it and gets SLVERR.
==================  =========================================================

Each test also reads ``IRQ_STATUS`` and ``ERR_ADDR`` around the fills of
listed lines. Before them it checks that ``ERR_ADDR`` holds the line of the
first error of the test (a victim read, a failed write-back or a clean's
read) with VALID set, and then writes ones to clear ``FILL_ERR`` and VALID.
A fill that memory answers OKAY must leave ``FILL_ERR`` clear and VALID at
0, with ``ERR_ADDR`` still holding the earlier line and its slice bits
reading 0. Reads that copy a listed line from the write-back buffer are
checked in the same way. In ``poison_table_full`` the interrupt check at the
end still needs ``POISON_LOST``, so that bit is not cleared.

The specification does not say whether a clean of a line with an
uncorrectable word lists the line, so ``poison_clean`` prints the table after
the clean and does not check it.

The further tests add these plusargs:

=================  =========================================================
Plusarg            Meaning
=================  =========================================================
``+POLICY``        CTRL.POLICY of the test
``+EPSILON``       EPSILON register (random when absent)
``+COVER``         PDP_CFG.COVER
``+EPOCH``         PDP_CFG.EPOCH
``+LINES``         Lines per set of ``pdp_loop``
``+MASK``          Way mask of the looping or scanning class
``+SHUFFLE``       Random working-set order in ``repl_scan`` (1)
``+STEADY``        Passes of ``pdp_loop`` after the PD has been learned
``+PASSES``        Passes of ``repl_loop``
``+CHUNKS``        Chunks of 1024 reads per class in ``pdp_b2b``
``+WINDOW``        Measuring window of ``maint_partition`` in cycles
``+WB_LATENCY``    Write-back latency of memory in ``maint_partition``
``+MAX_ERRORS``    Errors after which the test stops (default 30)
=================  =========================================================

Unit testbenches
----------------

Six units of the slice have testbenches of their own in ``dv/unit``, and
the home node's units have theirs in ``dv/hn/unit``. Each drives its unit
alone, checks it against a reference kept in the bench and against the
unit's bound checkers, and ends with a line that starts with ``PASS``. The
command that builds and runs a bench, from the repository root, is on its
first line. A slice bench is named after its folder and a home node bench
after its file without ``tb_``, because ``dv/hn/unit/io`` holds five.

===========  ===============================================  =======
Bench        Units                                            SET_W
===========  ===============================================  =======
data         ``atc_data``, ``atc_dwq``, SECDED encoder and    7
             decoder
frontend     ``atc_fe_hold`` and ``atc_fe_quota`` with the    none
             read channel's sizes
learn        ``atc_learn``, sampler and histograms            10
mshr         ``atc_mshr``, ``atc_mshr_entry``                 10
regs         ``atc_regs``, quota and counter registers        7
tagpipe      ``atc_tagpipe``, ``atc_repl``,                   10
             ``atc_tag_decide``
hn_decide    ``atc_hn_decide``                                none
hn_pipe      ``atc_hn_pipe``, ``atc_hn_decide``,              2
             ``atc_hn_bib``
hn_tracker   ``atc_hn_tracker``, nine tests                   2
hn_dbuf_cmp  ``atc_hn_dbuf`` and ``atc_hn_cmp``               none
hn_intake    ``atc_hn_intake``                                none
hn_memif     ``atc_hn_memif``                                 none
hn_regs      ``atc_hn_regs``                                  7
hn_snoop     ``atc_hn_snoop``                                 none
===========  ===============================================  =======

``make unit`` builds and runs all of them in Verilator, each by the command
on its first line but with its model in ``build/unit/<bench>``. A bench whose
second line starts with ``// Tests:`` is run once for each test named there,
with ``+TEST=<test>`` added, and each run counts as a result of its own
(``hn_tracker:queue``). The benches share ``JOBS`` compile jobs, two to a
bench, and the largest start first. A run passes when the bench builds, exits with 0 within ``UNIT_TIMEOUT`` seconds
(300 by default) and prints exactly one pass line and no line that starts
with ``FAIL`` or ``ERROR`` or holds ``%Error`` or ``%Fatal``. Anything else,
a crash or a time-out among them, is a failure. A bench that finds an error
ends with ``$fatal``, so it also exits non-zero when run by hand, and the
runner names a failure line that comes with exit 0 as a fault of the bench.
The target prints one line per run with its build and run times and fails
if any run fails. ``python3 dv/unit/run.py regs hn_snoop``
runs some of the benches alone.

The tag pipeline bench is built with its loops left rolled
(``--unroll-count 1``). Unrolled, its loops over sets and ways gave several
times as much C++, which had not compiled after 20 minutes with two jobs.

From a clean build, ``make unit JOBS=4`` took 11.4 minutes on the shared
machine (a load of about 20 on eight cores), 9.8 of them in the tag pipeline
bench's build. All six benches passed. A second run with no source changed
skips the builds and took 39 seconds. The eight home node benches and
frontend, run alone from a clean build with ``--jobs 3``, took 9.9 minutes,
5.8 of them in the tracker bench's build, and all passed. CI does not run
the target, because a clean build takes too long there.

Formal
------

The unit proofs are described in the Sign-off document, section Formal.
This section covers the proof of the port answers and its checker.

``ports.sby`` checks the rule of the Interface specification, section
Ordering, at the upstream port: every request accepted on AR or AW is
answered once (one R burst ending in RLAST, or one B), and the answers of one
ID on one channel come in acceptance order. The formal top
(``atc_ports_fv``) holds ``atc_frontend`` and ``atc_resp``, wired as
``atc_slc`` wires them. Everything behind them (tag pipeline, data unit, MSHR
file, write-back buffer) is left out, and its signals into the two units are
free inputs, held only by the back-end contract below. The issue arbiter of
the front end drives nothing that the properties see, so Yosys removes it.

The units have no size parameters, so the script narrows the shared
constants before it reads the RTL: 4 read and 2 write trackers, 2 classes
and 1-bit IDs (the ports keep their widths). The requester is limited to IDs
0 and 1, classes 0 and 1, two lines (address bits 47 to 10 zero) and bursts
of up to four beats, with the slice ID strapped to 0, the tracker quotas at
their reset values and the data inputs tied to zero. The reorder buffer and
the write data buffer are the free-data stand-in (``atc_ram_1r1w_free.sv``).

Only a bounded proof finishes in the time CI allows. Unrolling gets about
twice as slow with every step (the read task reached step 11 in 160 s on a
loaded machine). Run outside CI for 15 minutes, abc pdr proved
``pa_enter_held`` of both channels unbounded but none of the other
properties, and k-induction would need lemmas on the order links of both
units, which are not written.
The read task runs to depth 10 from reset and the write task to depth 11.
That is enough for a full tracker file with a request waiting in the
holding buffer, two answers of one ID in order, a four-beat error burst and
a write waiting for an MSHR, as the cover tasks show (steps 5 to 9), but
not for everything that can happen later.

The port properties are in ``atc_ports_order_prop``, one copy a channel. It
counts the requests of each ID accepted and not yet answered, and those not
yet in a tracker. One request is watched: the one accepted when the free
input ``pick`` is high (the read in ``rd_bmc``, the write in ``wr_bmc``). At
its handshake the property module records its ID, its length, the error it
must get (SLVERR for AxLEN > 0, DECERR for a slice mismatch) and how many
older requests of its ID are unanswered. It finds the watched request's
tracker entry by counting the requests of its ID that leave the holding
buffer ahead of it, and marks the output register as holding it when the
responses unit loads that entry.

=====================  ======================================================
Property               Meaning
=====================  ======================================================
``pa_answer_open``     An R beat or a B carries an ID with an accepted,
                       unanswered request
``pa_enter_held``      A request enters a tracker only if one of its ID waits
``pa_order``           When an answer of the watched request's ID ends, it is
                       the watched request's exactly when every older request
                       of that ID has been answered
``pa_beats``           The watched read has ARLEN + 1 beats with its ID, and
                       RLAST on the last only
``pa_error``           A watched burst or slice mismatch is answered SLVERR or
                       DECERR on every beat
=====================  ======================================================

A duplicate answer fails ``pa_order`` or, once nothing of its ID is left,
``pa_answer_open``.

The back-end contract is in ``atc_ports_env_prop``. It keeps, for every
tracker entry, whether its completion is due (set when the responses unit is
told of an entry without an error) and whether a write has passed S3.

=====================  ======================================================
Assumption             Meaning
=====================  ======================================================
``pe_rd_d3_due``       A D3 line comes only for a read whose completion is due
``pe_rd_wait_due``     A read waits for an MSHR in S3 (allocate, merge or
                       bypass) only if its completion is due, which ends it
``pe_rd_once``         Not both for one read in one cycle
``pe_mshr_held``       ``mshr_done`` stays high while a read waits for that
                       MSHR in the responses unit
``pe_wr_pass``         A write passes S3 (any outcome but a return) once,
                       only with its completion due and its data and line
                       order in (``wr_ready`` of the front end)
``pe_wr_d4_due``       A D4 write completion only for a passed, due write
``pe_wr_bdone_due``    A bypass B only for a passed, due write
``pe_wr_once``         No two completions of one write in one cycle
``pe_install_op``      Only the install operation ends in ``KIND_INSTALL``
=====================  ======================================================

The proof leaves out the data, which the scoreboard checks, and the issue
arbiter and the back end, which decide when a completion comes. It covers
no more than two IDs, two classes, the narrowed tracker counts and bursts
of four beats, and nothing beyond its depth. It shows nothing about
progress: a request that is never answered breaks no property above.

In simulation ``dv/checkers/atc_ports_chk.sv`` is bound into ``atc_slc``.
It instantiates both property modules, the order module for R and B with
8-bit IDs and with ``pick`` tied high (each channel watches the next request
accepted after its watched one is answered), and the contract module on the
real signals of the back end, so every assumption above is an assertion in
every top-level test. At the end of a test a final assertion
(``a_ports_drained``) requires every accepted request to have been
answered, and the checker prints how many answers it saw and watched. Tests
that end normally drain the requester before they finish. Progress, which
the proof does not show, rests on this check and on the testbench's
watchdog.

With the checker, the whole test list passed in Verilator apart from the
nine isolation tests listed in the known issues (81 passed), and every
passing test ended with nothing unanswered. In the event simulator
``smoke``, ``random_multi.few_ids``, ``random_multi.single_id``, ``errors``,
``reset_mid`` and ``rv2_partial_burst`` passed. ``random_multi.few_ids``
watched about 140 reads and 150 writes of its 2,500 reads and 1,600 writes.

To see that the checks can fail, we took a copy of the RTL in which the R
scheduler of ``atc_resp`` ignores ``rd_head``, so a younger read of an ID can
be sent first. ``rd_bmc`` found a counterexample to ``pa_order`` at step 7.
``random_multi.few_ids`` failed ``u_ports_chk.u_rd.pa_order`` in both
simulators, beside the order checks of the front end and the responses
unit (in Verilator with ``+verilator+error+limit+200``, because it stops at
the first failed assertion), and in the event simulator also
``a_ports_drained`` at the end.

The contract assertions were tried the same way, on a copy in which the
data unit reports a D4 completion for every write, also for those that wait
for an MSHR or bypass. ``random_multi.few_ids`` in the event simulator
failed ``pe_wr_d4_due``, ``pe_wr_bdone_due``, ``pe_wr_pass`` and
``a_ports_drained``, beside the order and issue checks of the front end.

Home node memory manager
~~~~~~~~~~~~~~~~~~~~~~~~

``hn_memif.sby`` proves the port rules of the Home node interface
specification, section Manager port, and of the Home node microarchitecture,
section Memory manager, on ``atc_hn_memif`` alone. The formal top
(``atc_hn_memif_fv``) drives the tracker and BIB request ports and the
slice's side of the AXI port from free inputs, held only by the assumptions
below. The data buffer is replaced by a registered read whose line is the
number of the slot read, so every W beat names the write it carries.

The manager takes its sizes from the shared constants, so the script
narrows a copy before it reads the RTL, as for the port answers. At every
size the tracker slots come first and the BIB slots after them, and the top
bit of the slot number marks a BIB slot. The classes
(16), the 39-bit line addresses and the four places of the W queue keep
their full sizes.

==============  =====================  ========  ===============================
Task            Slots (tracker + BIB)  Slot ID   Run
==============  =====================  ========  ===============================
``prove``       4 + 2                  3 bits    k-induction, depth 3, CI
``prove_wide``  8 + 4                  4 bits    k-induction, depth 3, CI
``prove_full``  64 + 16 (full size)    7 bits    k-induction, depth 3, outside CI
``bmc``         4 + 2                  3 bits    port properties without the
                                                 lemmas, depth 12, outside CI
``cover``       4 + 2                  3 bits    cover statements, depth 14, CI
==============  =====================  ========  ===============================

The proof keeps a ghost of every slot. Its read and its write are each
free, waiting (taken from the tracker or the BIB and not yet presented),
shown (presented, not yet taken by the slice) or out (taken, no R or B
yet), and the ghost holds the line and class each request came with. A
second ghost lists the writes in the order of their first AW, until their W
beat is taken. A first presentation is an AR or AW with its valid high that
was not presented and refused in the cycle before.

=========================  =================================================
Property                   Meaning
=========================  =================================================
``a_quiet_ready``          While ``rst_n`` or ``init_done`` is low, the three
                           request readies, RREADY and BREADY are low
``a_quiet_valid``          ARVALID, AWVALID and WVALID are low from the first
                           clock edge in reset until ``init_done`` is high
``a_ar_room``,             A first presentation has the room bit of the class
``a_aw_room``              in its AxUSER high
``a_ar_stable``,           An AR or AW that was refused is presented again in
``a_aw_stable``            the next cycle with the same ID, address and user
``a_ar_once``,             A first presentation is of a waiting access of its
``a_aw_once``              slot, with the address ``{line, slice_id, 0}`` and
                           the class of the request
``a_ar_hs_once``,          A handshake on AR or AW takes a waiting or shown
``a_aw_hs_once``           access, never one already taken
``a_ar_wait``,             The bounded wait below
``a_aw_wait``
``a_w_order``              While WVALID is high, some write has had its first
                           AW without its W beat, and the beat carries the
                           line of the oldest such write
``a_w_stable``             A refused W beat is presented again with the same
                           line
``a_w_backlog``            At most six writes wait for their W beat (the four
                           queue places and the two stages of the W output)
=========================  =================================================

Together, ``a_ar_once`` and ``a_ar_stable`` mean that every read taken from
the tracker is presented at most once and taken by the slice at most once.
The same holds for writes. ``a_w_order`` gives the AW order of W beats that
the Manager port section asks for, and it still allows a W beat before its
AW handshake.

We first meant to prove that every access is eventually presented when the
room bits are high for two cycles in a row infinitely often and the slice
answers every access. That does not hold, and no liveness property is
proved. The manager chooses by the room bits of one cycle and presents in
the next, so a read must be chosen in the first cycle of the pair. If
another waiting read comes first in the round-robin order in that cycle,
ours is chosen in the second cycle and put back when its bit falls in the
third. ``c_ar_missed_thrice`` shows one read missing three such windows while
the reads of other slots go out, and this can repeat for as long as other
slots keep reads waiting.

What is proved instead is a bound. A waiting read whose class has its room
bit high and whose AR port is free (ARVALID low or ARREADY high) in each of
``HN_TRK + 1`` consecutive cycles is presented in one of them.
``a_ar_wait`` counts such cycles for each slot and allows at most
``HN_TRK``. A write is presented within ``HN_SLOTS + 1`` such cycles,
provided that in each of them at most two writes wait for their W beat,
because the manager stops choosing writes while its W queue is full. An
environment that offers such a stretch infinitely often therefore gets
every access presented. At most 4 such cycles pass without a presentation
for a read and 6 for a write at the narrow size, and 64 and 80 at full
size. ``c_ar_wait_bound`` and ``c_aw_wait_bound`` show that the narrow
bounds are reached.

=====================  ======================================================
Assumption             Meaning
=====================  ======================================================
Reset and sweep        The first cycle is in reset. ``init_done`` is low
                       after a cycle in reset, and once high it stays high
                       until the next reset, as the filter sweep's flag
                       does. ``slice_id`` is constant.
``e_ar_slot``,         A read is requested only for a tracker slot without
``e_trk_aw_slot``,     a read in the ghost, and a write only for a tracker
``e_bib_aw_slot``      or BIB slot without a write
``e_ar_line``,         A read and a write of one slot that are live together
``e_trk_aw_line``,     carry the same line and class. The specification
``e_same_slot``        allows one slice access a slot, which makes this hold
                       trivially, and the proof allows both at once.
``e_r_slot``           An R handshake only for a read that is out
``e_b_slot``           A B handshake only for a write that is out and whose
                       W beat was taken
=====================  ======================================================

Everything else is free in every cycle: the room bits, ARREADY, AWREADY,
WREADY, RVALID, BVALID and the response codes.

The induction closes at depth 3 with lemmas (``l_*``) that tie the slot
table, the output registers, the round-robin pointers, the W queue and the
two W stages to the ghost by hierarchical reference. The lemmas are proved
along with the properties. The ``bmc`` task checks the port properties
without them, from reset.

=======================  ====================================================
Cover                    State reached
=======================  ====================================================
``c_ar_room_lost``,      A presented AR or AW stays while its room bit is low
``c_aw_room_lost``
``c_ar_back``,           A chosen access whose room bit fell goes back to
``c_aw_back``            wait
``c_w_before_aw``        A W beat is taken while its AW is presented and not
                         yet taken
``c_w_queue_full``       The W queue holds four writes
``c_bib_turn``           A BIB write goes straight out while a tracker write
                         with room arrives in the same cycle
``c_ar_wait_bound``,     A read waits 4 cycles and a write 6 under the bound
``c_aw_wait_bound``      above
``c_ar_missed_thrice``   A read misses three two-cycle windows of its room
                         bit
=======================  ====================================================

The cover task reaches all of them, at steps 4 to 13.

To see that each property can fail, we planted one fault per property in a
scratch copy of ``atc_hn_memif.v``, which was not kept. Every faulty copy
failed ``prove`` (a counterexample from reset for the two quiet faults, an
induction step that does not close for the others) and gave a
counterexample from reset in ``bmc``:

==========================================================  =================  ====
Fault                                                       ``bmc`` fails      Step
==========================================================  =================  ====
ARVALID not gated by the room bit                           ``a_ar_room``      4
AWVALID not gated by the room bit                           ``a_aw_room``      4
ARVALID gated by the room bit also after the first cycle    ``a_ar_stable``    5
AWVALID gated by the room bit also after the first cycle    ``a_aw_stable``    5
Requests, RREADY and BREADY taken without ``init_done``     ``a_quiet_ready``  2
AR output register not cleared in reset                     ``a_quiet_valid``  2
Chosen read left waiting in the table                       ``a_ar_once``      6
Chosen write left waiting in the table                      ``a_aw_once``      6
AR output reloaded only when ARVALID is low                 ``a_ar_hs_once``   5
AW output reloaded only when AWVALID is low                 ``a_aw_once``      5
AR round-robin pointer never moves                          ``a_ar_wait``      10
AW round-robin pointer never moves                          ``a_aw_wait``      11
W queue read at its newest entry                            ``a_w_order``      9
W data taken from the buffer register even when held        ``a_w_stable``     6
W queue room ignored                                        see below
==========================================================  =================  ====

The fault that ignores the W queue's room cannot show at 4 + 2 slots,
because six write slots never make more than six writes wait. ``prove``
failed on it in the induction step, and ``prove_wide`` with its base case
raised to depth 14 found ``a_w_backlog`` failing at step 11.

``make formal-hn`` runs ``prove``, ``prove_wide`` and ``cover``. On two
cores (``taskset -c 0,1``) of a machine shared with other jobs it took
39 s, and 57 s for a slightly smaller version under a heavier load, so the
three tasks are part of ``make formal``. ``make formal-hn-long`` runs
``prove_full`` and ``bmc`` outside CI. On one core of the same machine
``prove_full`` took 4.4 to 6.3 minutes, almost all of it in the last
induction step, and ``bmc`` took 19 to 31 s.

The proof covers the port rules only. The fixed burst attributes, the
strobes and line bits of the W beat, the R data path, ``rd_done``,
``wr_done``, the error ports and ``idle`` are checked by the bound checker
``atc_hn_memif_chk`` in simulation and not here. The assumptions are not
asserted in simulation as a whole: the checker asserts that a slot is free
when it is requested and that R and B name a slot that is out, but not the
same line and class of a read and a write of one slot.

Not covered here
----------------

Two rules of the poison table depend on timing that the top-level tests do
not control: a line reported in the cycle its entry is cleared, and two
lines reported in one cycle. No top-level test reaches either. Layout, gate-level simulation and equivalence
checks are not run.

PDP can only be entered through a policy change, whose state reset clears
the sampler histories too, so at the top level the clearing after reset is
never seen alone. The learning unit testbench checks it with a reset in the
middle of PDP traffic. The rule that takes the matching slot written last
cannot be told apart at the ports either: a reuse invalidates its slot
before the access writes a new one, so no two valid slots of one history
ever hold the same partial tag.

Home node
---------

The home node has its own testbench, ``tb_hn``, built around one ``atc_hn``
with a memory model in place of the slice. Expected values come from the
reference model, the requester models and the checkers, none of which reads
state inside the RTL apart from the bound checkers.

Testbench
~~~~~~~~~

As in the slice's testbench, all pins go through one interface
(``atc_hn_if``) and one clock loop drives after the falling edge and samples
just before the rising one. Handshakes of a cycle are passed to the model in
port order, then to the testbench's own state.

=====================  ======================================================
Component              What it does
=====================  ======================================================
Caching requester      Nodes 0 to 15. A MESI cache of a set number of lines
                       (``capacity``), a fill buffer where a granted line
                       waits for a way, and a write-back buffer
                       (``wb_depth``, two by default) for WriteBack and
                       Evict. Clean lines are mostly dropped silently, and
                       a dirty victim is written back. Snoops are answered
                       after a random delay in a set range, from wherever the
                       line is at that time (cache, fill buffer or
                       write-back buffer). CompAck is sent as soon as the
                       completion arrives. Every completion is checked
                       against its request, and the data of every read
                       against the latest store.
Non-caching requester  Nodes 16 to 31. ReadOnce, and WriteUnique with
                       random strobes. A ReadOnce may return any
                       value the line had since its request.
Interconnect           Presents one request at a time, taken round-robin
                       from the nodes' queues and held until its handshake.
                       A node can be held back (``hold_node``) so that its
                       request arrives after others. With ``follow_room``
                       it presents a request only in a cycle in which its
                       class's room bit is high, taking the classes in
                       turn. Snoop responses are returned in random order,
                       and can be held per node or per snoop ID, ``m_snp_ready`` and
                       ``m_cmp_ready`` are random at a set percentage, and
                       CompAcks are returned in order. It checks that
                       every completion of a line comes in arrival order,
                       never while a CompAck of that line is owed, and
                       never while the transaction's snoop responses are
                       still owed.
Memory                 An AXI4 slave in place of the slice. Reads and
                       writes are answered out of order after 20 to 200
                       cycles. AR, AW and W each stall 20 % of the cycles.
                       A read or write error can be set per line, or for
                       every access at once, answered SLVERR or DECERR, and
                       a failed write leaves the line as it was. R and B
                       can each be held back and released together. The
                       performance tests use a fixed latency and no stalls.
                       The room bits of a class can be tied high, held
                       low, dropped for one cycle after a high cycle at
                       random, or raised for two cycles between gaps of
                       3 to 8. Every cycle the memory checks that AR, AW and
                       W stay up and unchanged until taken, and that AR and
                       AW rise only in a cycle in which their class's room
                       bit is high.
                       A share of the accesses can take a second, longer
                       latency, as the slice's misses would.
APB driver             Register reads and writes, polls of STATUS.
Watchdog               Ends a test that stops making progress.
=====================  ======================================================

Each test starts with a reset and waits for the init sweep. From the STATUS
read that finds READY set until the next reset, the testbench checks in
every cycle that ``s_srsp_ready``, ``s_ack_ready``, ``m_axi_rready`` and
``m_axi_bready`` are high. A test's name
may carry a variant after a dot, and ``@N`` in ``dv/hn/tests/list.txt``
selects the ``SET_W`` build. Most tests run at ``SET_W`` 2, so that sets fill
quickly, and the full-size variants at 10.

Reference model
~~~~~~~~~~~~~~~

``atc_hn_ref_pkg`` follows every transaction from its handshake to its retire,
every BIB entry from its snoop to its free, and every slice access from AW
or AR to B or R. For each line it keeps the filter entry, the state each
caching node may hold the line in, and the latest value and the slice's copy
byte by byte where they are known. In exact mode, set before the first
request, it also keeps the filter rows and predicts every lookup: the
decision table, the way, the victim (lowest invalid way, else lowest
NRU-clear way that is not busy, else lowest way that is not busy) and the
NRU update. Exact mode needs one request at a time, so that lookups happen
in a known order. In the other tests the model checks only the global rules:

* Every node that may hold a line is among the targets of a snoop of it.
* A snoop response fits what the node may hold, and a completion's opcode,
  state and error bit follow the specification.
* A completion comes after all its snoop responses, after its data and, where
  required, after the slice's B, and the transactions of a line complete in
  arrival order with none while a BIB entry holds the line.
* A dataless completion is never given to a node that no longer holds the
  line, and no grant leaves another node with a copy it may not keep.
* Every slice read and write is one that the transaction's plan needs, in
  its class, at its time, with the right strobes and data. Read data equals
  the memory image.
* Every read returns the latest value, and a ReadOnce a value the line held
  since its request.
* At the end nothing is outstanding and no set holds more than 16 lines.

The model also keeps the value that every event counter must read once the
home node is idle, counted from the last reset or from the last time the
test cleared the counters:

=================  ===========================================================
Counter            What the model counts
=================  ===========================================================
``REQ[k]``         Every ``s_req`` handshake by opcode, refused requests
                   included
``FILTER_HIT``     Lookups of requests that are not refused and find their
                   line. The model looks every such request up once, in exact
                   mode at its turn and otherwise at its first message, and
                   the filter state of a line is exact in both modes (a
                   request for a line in the BIB waits until the BIB entry is
                   freed, after its snoop). So hits and misses are predicted
                   one by one in every test, and their sum is the number of
                   requests not refused
``FILTER_MISS``    The other lookups of those requests
``SNOOP``          ``m_snp`` handshakes
``BACK_INV``       In exact mode the victims the model predicts, otherwise the
                   snoops with IDs 64 to 79
``DIRTY_RSP``      Responses with data and dirty that count as an answer:
                   those to a snoop that is outstanding from a target that has
                   not answered, including the ones logged as
                   ``ERR_SRSP_DIRTY_SHARED``
``ECC_CORR``       Lookups that find an injected single-bit error
``ECC_UNCORR``     Lookups that find an injected double-bit error
=================  ===========================================================

``env.finish`` reads all fifteen counters over APB after the home node is
idle and compares them with the model. A test that clears the counters on
purpose clears the model's copy with them (``env.clear_counters``).

Filter error injection runs in exact mode. The test arms ``FILTER_INJECT``
and tells the model (``arm_injection``). The model plants the error in the
next row that a lookup writes, which is a lookup that changes an entry of
the set or finds an error. The next lookup of that set then counts a
corrected error, or treats the way as invalid, counts an uncorrectable one
and loses the line the way held, and the decision table is applied to what
is left.

Responses and CompAcks that the home node must drop can be announced to the
model (``expect_dropped``). The environment sends such messages with
``inject_response`` and ``inject_ack``, and a caching node can be told to
answer its next snoops with a dirty line of our choice (``dirty_answers``).
The port checker lets through exactly as many unexpected CompAcks as were
injected. The model has a self-test of its own,
``test_hn_ref``.

Checkers
~~~~~~~~

One checker is bound into each unit, and ``atc_hn_ports_chk`` into the top.
Each is listed in ``dv/hn/checkers.f`` and runs in every test and in the unit
benches that hold its unit. The list also holds ``atc_since_reset``, the
count of cycles since reset that ``atc_hn_pipe_chk`` shares with the slice's
checkers.

======================  =====================================================
Checker                 What it checks
======================  =====================================================
``atc_hn_intake_chk``   Holding buffer depth and READY, the room promise,
                        allocation in arrival order (in the handshake cycle
                        when nothing waits), the request checks, the line
                        written at allocation, the error log
``atc_hn_tracker_chk``  Handshakes held until taken, allocation, exactly one
                        S3 result per issue, only the oldest entry of a line
                        issued, line queues, one state at a time, retire only
                        with nothing outstanding and within one round,
                        completions only for valid entries
``atc_hn_pipe_chk``     Init sweep length, issue to S3 in three cycles, no
                        refused request in the pipeline, forwarding, filter
                        invariants against its own copy of the rows, victim
                        choice, BIB parks including the last victim, one
                        snoop a cycle and never to nobody, the plan way, ECC
                        events
``atc_hn_bib_chk``      Allocation, line match, events only for entries that
                        wait for them, the write handshake and the free
``atc_hn_snoop_chk``    Request contract, ``m_snp`` order and handshake, a
                        model of the response masks that predicts every done,
                        error and line written
``atc_hn_memif_chk``    Request contract, nothing taken or presented before
                        the init sweep ends and readies high after it, AXI4
                        handshakes and fields, AR and AW first presented
                        only in a cycle with their class's room bit high,
                        no class held up by one without room, W order and
                        lines, responses, the error log
``atc_hn_cmp_chk``      Completions sent in order with the line read for
                        them, one a cycle without backpressure, hold stage
                        occupancy, ``m_cmp`` handshake rules, CompAck
``atc_hn_dbuf_chk``     Port rules and a shadow copy of every slot that
                        predicts every read
``atc_hn_regs_chk``     APB4 rules and a register model that predicts every
                        read, refusal and ``irq``
``atc_hn_ports_chk``    Valid held with stable fields until ready on every
                        port, message fields, the room promise, no room
                        while READY is low or before the init sweep can
                        end, ARVALID and AWVALID raised only with their
                        class's room bit,
                        reset and the readies after the init sweep,
                        requests open per node and transaction ID, CompAcks
                        owed per home ID
======================  =====================================================

Tests
~~~~~

CI runs the tests of ``dv/hn/tests/list.txt`` through ``make test-hn`` (part
of ``make test``) in Verilator and in the event simulator. Exact mode is
marked in the table.

================================  ================================================
Test                              What it checks
================================  ================================================
hn_smoke                          Exact mode. ID and CONFIG, then one line
                                  through a miss, a shared read, an Upgrade, a
                                  ReadOnce of an M line, a WriteUnique, a
                                  WriteBack and an Evict, each step checked for
                                  its snoop, slice access and completion
hn_smoke.full_size                The same at ``SET_W`` 10
hn_decision_table                 Exact mode. Every reachable cell of the
                                  decision table, from caching and non-caching
                                  nodes and with stale presence bits, then every
                                  line read once more to see that no state leaked
hn_wb_race.snp_shared             Exact mode. A WriteBack held at the
                                  interconnect while a ReadShared snoops its line
                                  arrives after the snoop and gets a plain Comp
hn_wb_race.snp_invalidate         As above behind a ReadUnique, after the owner
                                  changed again, and after a WriteUnique removed
                                  the filter entry
hn_wb_race.snp_once               As above behind a ReadOnce, after which the
                                  WriteBack still writes the slice
hn_evict_race                     Exact mode. A held Evict arrives after a
                                  ReadUnique, a ReadShared or a WriteUnique took
                                  its line
hn_upgrade_lost                   Exact mode. A held Upgrade whose S copy was
                                  invalidated by another Upgrade or a
                                  WriteUnique gets CompData, with and without
                                  other sharers
hn_backinv_wb_pending             A back-invalidation meets a WriteBack of the
                                  same line that is still owed, with snoop
                                  answers at once and after 150 cycles. The
                                  slice must end with the latest data
hn_set_b2b                        Sixteen requests to distinct lines of one set
                                  back to back: allocations, SnpShared to each
                                  line's single owner, then evictions with
                                  WriteUniques mixed in
hn_line_order                     Six requests to one line from different nodes
                                  and classes released together, and a
                                  WriteBack followed by a ReadShared of the same
                                  line from one node in two classes
hn_held_snoop                     Sharers that answer after 400 cycles: neither
                                  the Upgrade's Comp nor the WriteUnique's slice
                                  write and Comp may come before the response
hn_victim_b2b                     A request for the NRU victim line zero to
                                  three cycles after the allocation that evicts
                                  it is accepted, and the back-invalidation of
                                  way 0
hn_compack_wb_buffer              Random traffic with two-line caches and a
                                  one-entry write-back buffer used only to make
                                  room for fills, snoop delays up to 40 cycles,
                                  so fills wait and snoops find lines in the fill
                                  and write-back buffers
hn_random.few_lines               Random traffic of 16 caching and 6 non-caching
                                  nodes over 96 lines in three classes a node,
                                  ``m_snp`` and ``m_cmp`` ready 70 % of the time
hn_random.noncaching              As above with 8 caching and 16 non-caching
                                  nodes
hn_random.upgrade_owned           As ``hn_random.few_lines`` with another
                                  seed, kept because it reaches an Upgrade of a
                                  line the filter holds unique at the requester
hn_random.full_size               ``SET_W`` 10, 4096 lines, 64-line caches,
                                  150 requests a node
hn_errors_request                 Exact mode. A wrong slice, caching-only opcodes
                                  from a non-caching node and the undefined
                                  opcode: error completion, ERR_INFO, ERR_ADDR,
                                  ERR_COUNT, ``irq`` through IRQ_MASK, the line
                                  untouched afterwards
hn_slice_errors                   Exact mode. Slice read errors give CompData I
                                  with the error bit and no CompAck, write errors
                                  a Comp with the error bit for WriteUnique and
                                  WriteBack, both logged with the slot, other
                                  lines unaffected
hn_perf_latency                   Exact mode. ReadShared without a snoop on 16
                                  lines, as a miss and as a shared hit: request
                                  to AR plus R to ``m_cmp`` must be at most 8
                                  cycles
hn_perf_cmp                       ReadOnce of new lines and ReadShared of shared
                                  lines: CompData in at least 95 % of 20,000
                                  cycles, and no snoop in that window
hn_perf_alloc                     The filter full of clean lines, snoops
                                  answered after 10 cycles: at least 10,000
                                  allocations in 20,000 cycles, each with a
                                  back-invalidation
hn_cex_victim_nonalloc            The pipeline model's H3 case with requests that
                                  do not allocate: a WriteBack, ReadOnce,
                                  WriteUnique or Evict of a line 1 to 4 cycles
                                  after its eviction waits for the BIB entry
hn_cex_retire_wake                The pipeline model's lost wake-up: every way of
                                  a set busy, an allocation looked up while a
                                  way's transaction retires 0 to 13 cycles later
                                  must complete, and evicts that way's line
hn_cex_forward_free               The pipeline model's forwarding case: an
                                  allocation 1 to 3 cycles behind a WriteBack
                                  that frees a way takes that way and evicts
                                  nothing
hn_bib_two_frees                  Design review H7: a dirty BIB entry's B and a
                                  clean entry's last response in one cycle, with
                                  a request parked on the clean line
hn_reset_mid                      Reset twice in random traffic: outputs and room
                                  low in reset, ports closed until READY, READY
                                  in time, a request taken in the first cycle of
                                  room and of ``s_req_ready``
hn_protocol_errors                Exact mode. Snoop responses with no snoop
                                  outstanding, from a non-target and from a
                                  target that already answered are dropped, and
                                  dirty data from one or two sharers of a Shared
                                  line counts as their answer and is discarded.
                                  CompAcks to a free entry, to an error
                                  completion's entry and a second CompAck are
                                  dropped. Each case checks ERR_INFO, ERR_ADDR,
                                  ERR_COUNT and IRQ_STATUS, the touched request's
                                  completion and data, and a later request
hn_room_quota                     Tracker quotas on four classes (reserves 4, 2,
                                  1 and 10, maxima 8, 64, 3 and 20) under random
                                  traffic, presented only with the class's room
                                  bit high. Every cycle each room bit is
                                  checked against the quota rule on the entries
                                  the model holds, no class holds more than its
                                  MAX and ``s_req_ready`` never falls. A class
                                  at its MAX, one refused by the shared pool and
                                  one entering by its reserve alone must all be
                                  seen
hn_room_quota.all_classes         Every class at reserve 1 and maximum 2, two
                                  nodes a class, under the same room checks.
                                  Every class must reach its maximum
hn_room_ignored                   The example under Acceptance and room: class 3
                                  at a MAX of 4, a fifth request waits and clears
                                  every room bit, class 5 of another line passes
                                  it at normal latency, a sixth stalls the
                                  channel until a class 3 CompAck, and a class 5
                                  request of the waiting line may not pass
hn_slice_room                     One class's ``m_axi_arroom`` and
                                  ``m_axi_awroom`` bits low for 1,500 cycles:
                                  no ARVALID or AWVALID of that class, its
                                  requests wait inside, and another class's
                                  reads (at most 8 cycles added) and writes keep
                                  the latency they had before
hn_isolation                      The isolation figure. A ReadUnique streamer at
                                  MAX 32 evicting into a full filter, and a
                                  protected class (tracker reserve 8, BIB
                                  reserve 2) reading Shared lines one in four
                                  cycles, both following the room bits. The
                                  same protected arrivals run alone first. The
                                  p99 from ``s_req`` to ``m_cmp`` must be at
                                  most 36 cycles and the completions in 20,000
                                  cycles as many as alone
hn_bib_quota                      Class 3 at a BIB MAX of 3 waits while class 5
                                  has allocated, then holds the reservation so
                                  that class 5's next eviction waits too and a
                                  ReadOnce that needs no entry goes on. With 2
                                  entries reserved for class 7, class 3 stops at
                                  14, and class 7 takes both reserved entries
                                  after the holder is served
hn_bounded_wait.bib               Design review H8 with the BIB full: an
                                  allocation waits while another class presents
                                  an allocation every cycle around each BIB
                                  free. The waiting request must take the first
                                  free entry, three rounds
hn_bounded_wait.set               The same with every way of the set busy and a
                                  ReadOnce queued behind the line that retires:
                                  the waiting request must take the first way
                                  that frees
hn_bounded_wait.quota             Design review H12: classes 2 and 4 at BIB
                                  maxima of 4 and 3 and a reserve of 9 unused.
                                  A class 4 free goes to nobody, and the next
                                  class 2 free goes to the waiting class 2
                                  request ahead of both classes' streams
hn_compack_wb_buffer.class_max
                                  Design review H4 with tracker maxima of 1 and
                                  2 for the two classes in use, requests that
                                  ignore the room bits, and no class over its
                                  MAX beyond the two that the holding buffer
                                  takes
hn_regs_quota                     Reset values of ``TRK_QUOTA``,
                                  ``BIB_QUOTA``, ``FILTER_INJECT`` and the
                                  counters. Quota writes up to each limit are
                                  taken, and every refused write (MAX zero or
                                  above the entry count, RESERVE above MAX,
                                  reserves summing above 63 or 15) gets PSLVERR
                                  and changes no quota. Partial PSTRB, writes to
                                  read-only registers and undefined addresses
                                  give PSLVERR and write nothing, and undefined
                                  addresses read zero. ``FILTER_INJECT`` holds
                                  what is written. Counters clear on any write,
                                  keep their value under partial strobes, and a
                                  request in the cycle of the clearing write
                                  counts after it
hn_filter_inject.single           Exact mode. A single-bit error planted in the
                                  way that the next allocation writes, in an
                                  invalid way and in another valid way: the next
                                  lookup of the set behaves normally, and
                                  ``ECC_CORR``, ``IRQ_STATUS.ECC_CORR`` and
                                  ``irq`` follow
hn_filter_inject.double           As above with a double-bit error: the way reads
                                  as invalid, so a ReadShared of the lost line
                                  misses and allocates that way again.
                                  ``ERR_FILTER_UNCORR`` is logged with the way
                                  and set, and ``ECC_UNCORR`` counts it
hn_filter_inject.b2b_single       Requests of one node and class presented in
                                  consecutive cycles. A single-bit error planted
                                  in invalid way 15 is found by the lookup right
                                  behind the injecting write, and by the lookup
                                  two behind it past a ReadOnce that writes no
                                  row. ``ECC_CORR`` counts one each time
hn_filter_inject.b2b_double       As above with a double-bit error, counted in
                                  ``ECC_UNCORR`` and logged once each time
hn_slice_errors_all               Exact mode. SLVERR and DECERR on the slice
                                  read of ReadShared, ReadUnique, an Upgrade
                                  treated as ReadUnique and ReadOnce, and on the
                                  slice write of WriteUnique (with and without
                                  merged dirty data), WriteBack, the dirty data
                                  of a ReadShared and a BIB entry: completion,
                                  ``ERR_INFO`` with the slot, ``ERR_ADDR`` and
                                  ``ERR_COUNT``
hn_error_burst                    24 ReadOnce and 24 WriteUnique, every access
                                  answered SLVERR, with R and B released
                                  together so that errors of both kinds arrive in
                                  the same cycle 24 cycles in a row.
                                  ``ERR_COUNT`` must equal the error responses
                                  and the log must hold one of the first cycle's
hn_reset_busy                     Reset with all 64 tracker entries busy on
                                  slice reads that are never answered and the
                                  holding buffer full, then random traffic on
                                  old and new lines
hn_reset_first_cycle              Exact mode. Three resets, each with a request
                                  waiting at the port and an APB access (ID,
                                  STATUS, a write of IRQ_MASK) in the first cycle
                                  after ``rst_n`` rises. The access completes at
                                  once, STATUS.READY is still clear and is read
                                  set within the sweep's bound, ``s_req_ready``
                                  stays low while READY is known clear, and the
                                  request is taken in the first cycle
                                  ``s_req_ready`` is high
hn_room_drop                      Class 13's ``m_axi_arroom`` and
                                  ``m_axi_awroom`` bits high for two cycles
                                  in every five to ten, with ARREADY and AWREADY
                                  high, under ReadUnique, ReadShared and
                                  ReadOnce misses, WriteUnique, WriteBack and
                                  the dirty write of a ReadShared, beside class
                                  2 with its bits high. Then random traffic with
                                  the bits of classes 5 and 13 dropped for
                                  single cycles and AR and AW stalls. Then class
                                  13 without room for 1,500 cycles while every
                                  class 2 request completes within 300 cycles of
                                  its handshake, and class 13's requests
                                  complete once its bits return
hn_port_idle                      A ReadOnce of class c and one of class d wait
                                  at the manager port with every
                                  ``m_axi_arroom`` bit low and ARREADY high.
                                  Both bits rise in cycle t and c's falls in
                                  t+1. ARVALID in t+1 must then carry d's read,
                                  or stay low with d's read following in t+2.
                                  c's bit returns in one-cycle pulses first,
                                  and c's read may go only after two high
                                  cycles of its bit. 40 rounds with 0 to 3
                                  other reads before each, then the same for
                                  full-line WriteUnique on AW. Both outcomes
                                  must be seen
hn_init_ready                     Resets of 6, 3, 13 and 4 cycles, the first
                                  from power-up and the others in random
                                  traffic, with STATUS polled back to back from
                                  the first cycle with ``rst_n`` high. Every
                                  ready, valid and room output of the request,
                                  snoop, snoop response, completion, CompAck
                                  and manager ports stays low in reset, in the
                                  first ``2**SET_W`` cycles and up to the setup
                                  cycle of the last read that finds READY
                                  clear. READY is read set within the sweep's
                                  bound, and a request waiting from reset on is
                                  taken in the first cycle of ``s_req_ready``
                                  (in alternate rounds, of its room bit)
hn_init_ready.full_size           The same at ``SET_W`` 10, two resets
hn_reset_short                    Resets of one, two and three cycles, then three
                                  of one to four, each taken in the cycle after a
                                  request handshake so that lookups are in the
                                  pipeline. Outputs low in every reset cycle, a
                                  request at the port from the first cycle after
                                  it, taken in the first cycle ``s_req_ready`` is
                                  high and completed as a miss, and random
                                  traffic checked by the model
hn_full_rate                      Every class at RESERVE 0 and MAX 64, 32 nodes
                                  offering a request every cycle, no backpressure
                                  on any channel, and the slice answering most
                                  accesses in 4 to 12 cycles and 12 % in 100 to
                                  200. Of 6,000 cycles the model must hold at
                                  least 60 requests in 4,000, ``s_req_ready``
                                  must fall (a full tracker) in at least 100,
                                  and all 16 classes must be seen. The oldest
                                  request in flight is printed
hn_retire_timing                  The retire rule of Order of events in a
                                  transaction, read on the room bit of a class
                                  at tracker MAX 1: ReadShared and ReadUnique
                                  with the CompAck held 1 to 13 cycles, ReadOnce
                                  and WriteUnique with ``m_cmp_ready`` low 0 to
                                  9 cycles, and ReadShared of an M line with the
                                  slice write's B 5 cycles before to 5 after the
                                  CompAck. The bit must rise in the cycle after
                                  the retire that the handshakes give, a ReadOnce
                                  of the line taken meanwhile must read the slice
                                  only after the retire, and a ReadShared
                                  presented in the retire cycle must meet the
                                  added read latency
================================  ================================================

Every request other than a WriteUnique carries random strobes, and every
request other than a WriteUnique or WriteBack random data, which the
specification says are ignored (design review H6). Every test ends by
checking that the error log and the interrupt status are clear, after the
error tests have cleared what they logged, and that every event counter
reads what the model predicts.

The performance tests print their figure on a line that starts with
``FIGURE``, and the bounded-wait tests print each round's wait in frees or
retires and in cycles the same way. ``hn_port_idle`` prints such a line with the
count of each outcome of the fallen bit. ``hn_victim_b2b``, ``hn_perf_alloc``,
``hn_isolation``, ``hn_bib_quota`` and the bounded-wait tests need the
``SET_W`` 2 build.

The room check of ``hn_room_quota`` works from the model's entries, which
end at the transaction's last port event, while the tracker keeps an entry
until the cycle after its retire. An entry that ended within the last eight
cycles (``+ROOM_SLACK``) is counted both ways, and a room bit is checked
only in the cycles where both counts give the same answer. Under load the
tracker was seen to retire up to six cycles after the last port event
(``hn_room_quota`` with seed 3 needs a slack of 6). The specification gives
the retire cycle of a lone transaction (measured by ``hn_retire_timing``) but
no bound on a retire that waits behind others, so the slack is not a limit of
the design. The test prints
how many bits were checked high, low and by a reserve alone, and how many
were left undecided. ``hn_isolation`` runs 40,000 cycles and is the longest
home node test (about 100 s of CPU in Verilator).

``hn_init_ready`` checks the closed ports up to the setup cycle of the
last STATUS read that finds READY clear, and no further, because the
specification does not say in which phase of a read the register is
sampled. READY only rises after a reset, so a read that finds it clear
proves it clear in its setup cycle either way. The sweep clears one set a
cycle, so READY is also clear in the first ``2**SET_W`` cycles after
``rst_n`` rises. ``hn_reset_mid`` and ``hn_reset_short`` check the same
window with a STATUS read every three cycles. They sample the ports on each
rising edge of ``clk`` from the first cycle with ``rst_n`` high, and take
the cycle of a read from that edge too.

Cover points
~~~~~~~~~~~~

The cover points of the home node are in ``atc_hn_cover``
(``dv/hn/checkers/atc_hn_cover.sv``), which is bound into ``atc_hn``. It is
compiled only into the coverage build, through ``dv/coverage/cover_hn.f``,
and ``make coverage`` fails when a point is missed (see Sign-off, section
Coverage). The points are written on the S3 result, the events and error
outputs between the units and the ports. Where a point needs the state of
an entry, it reads the tracker's or the BIB's registers.

The decision table is a covergroup sampled at every S3 lookup that ends
active. It crosses the seven request opcodes with five filter states: miss,
Shared with the requester's bit, Shared without it, Unique of another node
and Unique of the requester. A non-caching requester is never in the
presence vector, so its lookups of Shared lines count as Shared without it.
Every bin of the two coverpoints and every one of the 35 cells is a point.
All other points are ``cover property`` statements, each on a line of its
own, because Verilator merges cover statements that share a line.

===========================  =================================================
Group                        Cover points
===========================  =================================================
Decision table               each request opcode, each filter state, and the
                             35 cells of their cross
Parks                        an S3 park for each reason (``OUT_PARK_BIB``,
                             ``OUT_PARK_SET``, ``OUT_PARK_FULL``)
Wake-ups                     a parked entry woken for each reason, and a
                             lookup woken while still in the pipeline
BIB                          the BIB full, a clean entry's last snoop
                             response and another entry's B in one cycle, a
                             dirty victim's write handshake
Request and protocol errors  ``ERR_WRONG_SLICE``, ``ERR_BAD_OPCODE``,
                             ``ERR_SRSP_UNEXPECTED``,
                             ``ERR_SRSP_DIRTY_SHARED`` and
                             ``ERR_ACK_UNEXPECTED`` on the error output of
                             the unit that logs them
Slice errors                 an R with SLVERR or DECERR, and a B with one for
                             a WriteUnique, a WriteBack, a ReadShared's dirty
                             data and a BIB entry
Reservation                  taken by a request that waited for a BIB entry,
                             and by one that waited for a way; the holder's
                             lookup ending active with a BIB entry, and with
                             a way after a wait for one; another lookup
                             waiting for a BIB entry while one is free, and
                             another lookup of the holder's set waiting
Tracker maximum              for each of the 16 classes, the class holding
                             its ``TRK_QUOTA.MAX`` tracker entries, read from
                             the intake's quota counts
===========================  =================================================

``ERR_SRSP_DIRTY_TWICE`` has no point, because the ports cannot produce it
(see Not verified yet).

The rows of the design review get one or two points each, as far as one
cycle's signals can show the case.

====  ==================================  ====================================
Row   Cover point                         Condition
====  ==================================  ====================================
H1    ``cov_h1_third_in_line``            a request linked behind an entry
                                          that is not its line's head
H1    ``cov_h1_write_back_read_classes``  a ReadShared linked behind a
                                          WriteBack of the same node in
                                          another class
H2    ``cov_h2_upgrade_held``             an Upgrade with a dataless Comp
                                          waiting 64 cycles or more for its
                                          snoop responses
H2    ``cov_h2_write_unique_held``        the same for a WriteUnique
H3    ``cov_h3_victim_next_lookup``       an S3 lookup of the line that the
                                          previous S3 moved to the BIB
H3    ``cov_h3_victim_next_nonalloc``     the same for a ReadOnce,
                                          WriteUnique, WriteBack or Evict
H4    ``cov_h4_write_back_behind_ack``    a WriteBack waiting in the holding
                                          buffer while its node has a
                                          tracker entry that waits for
                                          CompAck
H5    ``cov_h5_evict_b2b``                evictions to the BIB in two
                                          consecutive cycles
H6    ``cov_h6_read_strobes``             a ReadShared accepted with strobes
                                          set
H6    ``cov_h6_write_back_strobes``       a WriteBack accepted with strobes
                                          not all set
H7    ``cov_h7_two_finish_parked``        two BIB entries finishing in one
                                          cycle while a request is parked on
                                          one of them
H8    ``cov_h8_full_again``               a lookup parking on the full BIB
                                          whose previous lookup did too, so
                                          that it was woken and lost the
                                          entry
H8    ``cov_h8_set_again``                the same for a set with every way
                                          busy
H9    ``cov_h9_last_entry_b2b``           the second of two back-to-back
                                          evictions taking the last free BIB
                                          entry
H10   ``cov_h10_write_unique_cmp_stall``  a WriteUnique's Comp held by
                                          ``m_cmp`` backpressure while a new
                                          request takes a tracker entry
H11   ``cov_h11_write_back_then_read``    a ReadShared linked behind a
                                          WriteBack of the same node
====  ==================================  ====================================

Unit testbenches
~~~~~~~~~~~~~~~~

Eight benches in ``dv/hn/unit`` drive units alone against a reference kept
in the bench, and every bench but ``tb_hn_decide`` also builds its units'
bound checkers. Each ends with a line that
starts with ``PASS`` and carries the command that builds and runs it on its
first line. No make target runs them, and CI does not.

=====================  ===============================  ======================
Bench                  Units                            What it checks
=====================  ===============================  ======================
``tb_hn_decide``       ``atc_hn_decide``                Every reachable cell of
                                                        the decision table
                                                        against the table
                                                        written row by row in
                                                        the bench
``tb_hn_pipe``         ``atc_hn_pipe``,                 Random lookups against
                       ``atc_hn_decide``,               a reference filter,
                       ``atc_hn_bib``                   back-to-back lookups
                                                        of a set, victim, set
                                                        and full parks, BIB
                                                        writes, and single and
                                                        double bit errors
                                                        planted in the filter
                                                        RAM (``SET_W`` 2)
``tb_hn_tracker``      ``atc_hn_tracker``               A model of the tracker
                                                        rules in the tests
                                                        random, queue, park,
                                                        full, errors (with
                                                        unexpected CompAcks),
                                                        directed, resv,
                                                        resv_bib and turns
                                                        (``SET_W`` 2). In
                                                        every test no entry
                                                        of a round-robin
                                                        channel is served
                                                        twice while another
                                                        waits in it.
``tb_hn_intake``       ``atc_hn_intake``                Holding buffer, READY
                                                        and room, allocation
                                                        order, request checks
                                                        and error log
``tb_hn_snoop``        ``atc_hn_snoop``                 Response masks, done,
                                                        data merge, response
                                                        errors including bogus
                                                        IDs, reset with snoops
                                                        outstanding
``tb_hn_memif``        ``atc_hn_memif``                 Room gating, room
                                                        bits that change
                                                        every cycle, the init
                                                        sweep, both AW and W
                                                        orders at the slice,
                                                        W lines, R and B,
                                                        slice errors
``tb_hn_dbuf_cmp``     ``atc_hn_dbuf``, ``atc_hn_cmp``  Merge rule on tracker
                                                        and BIB slots, read
                                                        ports, completions
                                                        under random
                                                        ``m_cmp``
                                                        backpressure, CompAck
``tb_hn_regs``         ``atc_hn_regs``                  Directed register
                                                        checks and random
                                                        accesses with error
                                                        and ECC events
                                                        (``SET_W`` 7)
=====================  ===============================  ======================

Protocol models
~~~~~~~~~~~~~~~

The home node's messages and its filter pipeline were also modelled in
Murphi before the RTL. The models, their results and what they leave out are
described in the Protocol models document, section Home node models.

Not verified yet
~~~~~~~~~~~~~~~~

* Per-class tracker quotas and BIB caps are not built, so nothing tests
  them. The port checker only checks that all room bits are equal.
* Filter errors are injected only in exact mode, one request at a time, so
  no test plants one under random traffic or into a row that a waiting
  request looks up.
* Counter saturation at 0xFFFFFFFF is not reached by any test.
* ``hn_protocol_errors`` covers every protocol error but
  ``ERR_SRSP_DIRTY_TWICE``, which the ports cannot reach. A snoop of a line
  that the filter holds as unique has a single target, so a second dirty
  response to it is a duplicate and logs ``ERR_SRSP_UNEXPECTED``, and dirty
  data to a snoop of a Shared line logs ``ERR_SRSP_DIRTY_SHARED``. The
  second-dirty rule, with the first line kept, is checked only in the snoop
  unit bench.
* Some cover points of the home node are not reached by any test yet. They
  are listed in Sign-off, section Home node results, with the case that
  would reach each.
* Of the home node only the memory manager's port rules are proved
  (Formal, Home node memory manager).
* In ``tb_hn`` a memory model stands behind the home node. The two blocks
  are tested together in ``tb_hn_slc`` (see Home node in front of the
  slice).
* The unit benches and the Murphi models are not part of CI.

Home node in front of the slice
-------------------------------

``tb_hn_slc`` places one ``atc_hn`` in front of one ``atc_slc``, as in the
system. The home node's manager port drives the slice's subordinate port,
and the slice's room outputs ``s_axi_arroom`` and ``s_axi_awroom`` drive
the home node's ``m_axi_arroom`` and ``m_axi_awroom``. Both blocks share
the clock, ``rst_n`` and ``slice_id``, and are reset together. Behind the
slice, the memory controller of the slice's testbench answers fetches and
write-backs out of order after 20 to 200 cycles. Every checker of both
blocks is bound in.

The requesters, the interconnect and the reference model are those of
``tb_hn``, so every load is checked against the latest store, every snoop
against the filter's holders and every slice access against the plan of its
transaction. The home node's memory model is switched to pass-through
(``external``): it drives nothing and only counts the accesses in flight,
so that the testbench waits for them. Memory starts with the pattern that
``tb_hn`` uses for lines never written, which we write into the slice's
memory image on the first fetch or write-back of each line. A line that the
slice returns wrong therefore shows up as a load that is not the latest
store, or as a slice read that differs from the model's image of the slice.

At the end of each test the slice must go idle with an empty memory
controller, its IRQ_STATUS, ECC counts and error address must be clear,
and for every class its HIT plus MISS count must equal the reads and writes
that the home node sent it in that class. ``@N`` builds the home node at
``SET_W`` N and the slice at N, or at 7 when N is smaller, since 7 is the
smallest slice build.

===============  ==========================================================
Test             What it checks
===============  ==========================================================
hnslc_smoke      The steps of ``hn_smoke`` (every opcode, each checked for
                 its snoop, slice accesses and completion), then a ReadOnce
                 of each written line, which the slice must return as
                 written. The slice's ID and CONFIG
hnslc_random     Random traffic of 16 caching and 6 non-caching nodes, 20
                 requests each, over 96 lines that share four slice sets
                 (24 lines a set), then a ReadOnce of every line. At least
                 one back-invalidation and one slice eviction must occur.
                 Home node at ``SET_W`` 2, slice at 7
===============  ==========================================================

``make test-hn-slc`` runs ``dv/hn_slc/tests/list.txt`` in Verilator and in
the event simulator, and ``make test`` includes it. Like ``tb_hn``, the
testbench is compiled without C++ optimization. On eight cores the Verilator
build takes about 5 minutes (more than 20 at the default optimization), and
the tests take 6 and 10 seconds. In the event simulator each takes 8 and
17 seconds, compilation included. There is no full-size variant, because a
second build of both blocks at ``SET_W`` 10 would add about 5 minutes to
CI.

