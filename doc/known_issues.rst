Known issues
============

Every test that fails, every feature not built yet and every weakness found
so far is listed here with its reason. The test runner reads the test
entries (a test name in literal quotes) and reports those tests as known
failures instead of failing the run.

Failing tests
-------------

The isolation tests run the requester as an interconnect that follows the
room bits. The streamer presents whenever its class has room, the protected
class reserves 8 read trackers, and latency is measured from the first
ARVALID. At the protected load that the specification guarantees (one read
every three cycles on average, the ``_light`` variants) every variant
passes, with a p99 of 11 cycles behind a read streamer and 9 behind the
full-line write streamer, and equal hit counts. The variants below offer a
read every 1.5 cycles (gaps of 0 to 3), a load the specification names as
too high for the pipeline beside a streamer. The protected class's queue
then grows. Its reads wait up to about 1,000 cycles in the interconnect for
their room bit, and behind the write streamer the p99 from ARVALID reaches
126 cycles. The hit counts still equal the counts without the streamer.
These variants run outside CI (see Run outside CI).

* ``isolation.lru``: p99 16 cycles from ARVALID, protected reads held up to
  971 cycles before ARVALID (limit 1)
* ``isolation.drrip``: p99 16 cycles, held up to 997 cycles
* ``isolation.pdp``: p99 16 cycles, held up to 1,056 cycles
* ``isolation.lru_max30``: p99 16 cycles, held up to 942 cycles
* ``isolation.drrip_max30``: p99 16 cycles, held up to 1,041 cycles
* ``isolation.pdp_max30``: p99 16 cycles, held up to 883 cycles
* ``isolation.lru_writes``: p99 126 cycles (limit 16), held up to 388 cycles
* ``isolation.drrip_writes``: p99 126 cycles, held up to 385 cycles
* ``isolation.pdp_writes``: p99 126 cycles, held up to 434 cycles

The scan tests that read the working set in a random order (the
``_shuffled`` variants, Verification plan, section Working set and scan)
miss the 85 % target under DRRIP in some orders. Every lookup of these runs
matches the model, so the slice behaves as specified and the miss belongs
to the policy as specified. After the first pass ``PSEL[c]`` stays between
496 and 513, the leader sets hardly miss on the working set, and the
follower sets lose the same working-set lines on every pass. SRRIP reaches
87.5 % in every order. ``repl_scan.drrip_shuffled`` runs in CI, the others
outside it.

* ``repl_scan.drrip_shuffled``: 83.47 % of working-set accesses hit (target
  85 %), seed 4, 128 KiB
* ``repl_scan.drrip_shuffled_seed9``: 83.20 %, seed 9, 128 KiB
* ``repl_scan.drrip_shuffled_16way``: 84.69 %, seed 1, 128 KiB with a 16-way
  mask
* ``repl_scan.drrip_shuffled_full_size``: 78.18 %, seed 5, full size

Run outside CI
--------------

The tests below are in ``dv/tests/long.txt`` and run with ``make
test-long``, in Verilator and in the event simulator, but not in CI. Each
repeats a feature that a shorter test of ``dv/tests/list.txt`` keeps in CI.
Coverage stays above its floor without them, and no mutant names them as
its test. The times are from
``make test-verilator`` and ``make test-event`` with ``JOBS=3`` on a shared
machine (load near 25 on eight cores), so they are high.

========================================  ===========  =====  ==============================
Test                                      Verilator    Event  Reason, and the test kept in CI
========================================  ===========  =====  ==============================
``pdp_loop.lines40``                      250 s        80 s   The longest test. The PDP loop
                                                              is kept by
                                                              ``pdp_loop.lines12``
``pdp_loop.lines24``                      158 s        77 s   As above
``policy_exact.pdp_full_size``            58 s         58 s   Exact PDP at full size. Kept
                                                              at 128 KiB by
                                                              ``policy_exact.pdp``, and the
                                                              full-size build by
                                                              ``random_multi.full_size`` and
                                                              ``regs.full_size``
``policy_exact.drrip_full_size``          41 s         46 s   As above, for DRRIP
                                                              (``policy_exact.drrip``)
``lru_exact.full_size``                   12 s         29 s   As above, for LRU
                                                              (``lru_exact``)
``isolation.lru``                         4 s          25 s   A known failure at twice the
                                                              specified load (see Failing
                                                              tests). The specified load
                                                              is kept by the ``_light``
                                                              variants
``isolation.drrip``                       4 s          31 s   As above
``isolation.pdp``                         4 s          24 s   As above
``isolation.lru_max30``                   4 s          21 s   As above
``isolation.drrip_max30``                 3 s          27 s   As above
``isolation.pdp_max30``                   4 s          23 s   As above
``isolation.lru_writes``                  4 s          20 s   As above
``isolation.drrip_writes``                4 s          37 s   As above
``isolation.pdp_writes``                  3 s          31 s   As above
``repl_scan.srrip_shuffled_full_size``    482 s        43 s   Random working-set order at
                                                              full size. Kept at 128 KiB by
                                                              ``repl_scan.srrip_shuffled``
``repl_scan.drrip_shuffled_full_size``    505 s        43 s   A known failure (see Failing
                                                              tests). As above, for DRRIP
                                                              (``repl_scan.drrip_shuffled``)
``repl_scan.drrip_shuffled_16way``        149 s        27 s   A known failure. A 16-way
                                                              mask, kept with 8 ways by
                                                              ``repl_scan.drrip_shuffled``
``repl_scan.drrip_shuffled_seed9``        75 s         20 s   A known failure. Another
                                                              order, kept by
                                                              ``repl_scan.drrip_shuffled``
``repl_scan.drrip_shuffled_seed6``        73 s         20 s   An order that meets the
                                                              target. As above
========================================  ===========  =====  ==============================

Together the rows above the scans took 551 of the 1,344 s of the slice's
tests in Verilator and 529 of the 2,383 s in the event simulator. The scan
rows were timed later, one test at a time with ``make test-long``'s
commands on a machine shared with other builds. Each has a time-out of an
hour in ``make test-long`` (``LONG_TIMEOUT``), where CI gives a test 15
minutes.

The slice tests of ``dv/tests/event_long.txt`` (29 tests, among them the
exact policy tests, the isolation tests at the specified load, the
replacement loops and scans, and the resets in traffic) run in Verilator in
CI, and in the event simulator only in ``make test-long``. The first 27
each took 45 s or more there in a CI run with eight jobs, 1,760 s of the
2,991 s that the slice's event-simulator runs took together. The two
random-order scans of the list joined them later. Run one at a time they
took 16 and 19 s on a quiet machine, where the set-order scans of the same
file took 14 s, and 65 and 90 s under a load near 33 on eight cores.
Dropping them keeps CI well inside its limit on a two-core machine. The
other 57 slice tests and every home node test run in both simulators in
CI.

Mutants
-------

Every mutant in the runs is killed or proved equivalent, apart from two
waived with their reasons in ``doc/mutants.rst``: m33 in the slice and m78
in the home node's BIB, whose write pointer never decides a pick in the
home node. The equivalence of m04 is proved with Yosys's equivalence
passes, because the equivalence checker gave no answer on it in three runs.
m84 (issue arbiter) is proved the same way, and the equivalence checker
was not run on it.

Features not built yet
----------------------

None. Every feature of the specification is in the RTL.

Weaknesses
----------

* The isolation target is met at the protected load the specification
  states and missed above it (see the failing tests). The tag pipeline
  serves one lookup a cycle, and a streaming class spends two slots per
  miss.
* The scan target is met under DRRIP only for some orders of the working
  set. In set order (``repl_scan.drrip``) the working set hits 87.3 %. In a
  random order, the same on every pass, it hit 81.93 % to 87.50 % at 128 KiB
  with 8 ways (mean 85.60 %, 12 of 40 seeds below 85 %), 82.06 % to 87.15 %
  with 16 ways (7 of 20 below), 78.18 % to 87.47 % at full size with 8 ways
  (mean 84.41 %, 11 of 20 below) and 78.77 % to 86.82 % with 16 ways (6 of
  10 below). SRRIP reaches 87.5 % in every order. Each seed was run on its
  own with the simulator commands of ``make test`` and ``make test-long``.
  ``make test`` runs one failing order (``repl_scan.drrip_shuffled``), and
  ``make test-long`` runs the full-size and 16-way cases and two more orders
  (Verification plan, Working set and scan). The selector resets to 512,
  its threshold, and both kinds of leader set take the same misses in the
  first pass, so the order decides which side of 512 it ends on. In a
  copy of the reference model (not committed, not run on the RTL) a reset
  value of 256 met 85 % in every order tried at both sizes, with the loop
  figure unchanged. The requirements leave the reset value open, but the
  specification states 512, so the change waits for a release that changes
  the learning unit, its specification and its layout together.
* Two-core CI times have varied widely. ``bash .ci/run`` limited to two
  cores passed in 34 minutes at commit 7278d8f and in 31 at 5a30dca. An
  earlier run at 69ed4de, beside a six-core run of the script on the other
  cores, took 89 minutes, 72 of them up to the end of coverage, where the
  same steps took 28.8 minutes at 6e4f583 in a later measurement on a
  quiet machine. We have not traced that difference. Scaled by it, a run
  now would take about 85 minutes, still inside the limit of 120.
* The Verilator runs of the slice's ``SET_W`` 7 tests and of the home
  node's ``SET_W`` 2 tests in ``make test`` use the coverage builds, which
  add the coverage counters and the cover modules and compile the home
  node's evaluation code at ``-O1``. CI therefore never runs those tests on
  the plain test builds of those sizes, and a fault that shows only there
  would not be seen. The slice's plain ``SET_W`` 7 build is still made by
  ``make test-long``.
* The full slice is synthesized and timed (``make synth``: +124.9 ps by the
  layout estimate, -700 ps before repair of wide nets) but not laid out.
  Only the 128 KiB build is laid out, unit by unit, so the wiring between
  units is timed only by the estimate.
* The proof that every accepted request is answered exactly once and in
  per-ID order at the slice's ports (``ports.sby``) is bounded: depth 10 for
  reads and 11 for writes, at 4 read and 2 write trackers, two IDs and two
  classes. Progress (every accepted request answered within a bound) is not
  proved, and is checked in simulation only, by the port checker's
  end-of-test assertion and the testbench's watchdog.
* The proof that a line is in at most one way and one MSHR, and that a
  reserved way is never a victim, is bounded, not unbounded: depth 14 for
  the MSHR and victim rules and depth 10, with way masks within four ways,
  for the tag rules (Sign-off, Formal, Lines in ways and MSHRs). It runs at
  a small size (two sets, a few tags, four MSHRs) with the victim choice
  left free under a rule that simulation asserts.
* The unit benches of ``dv/unit`` are run by ``make unit`` and not in CI,
  because the target took 11.4 minutes with four jobs on a loaded machine,
  most of it building the tag pipeline bench.
* Waiting requests that met their class limit keep their entries, so up to
  eight entries can wait on class limits (the specification allows it, so
  that per-line order holds), at most four of them of one class. A request
  of a third class that must wait can then find the queue full and go back
  to its class queue.
* The tag pipeline testbench models the replay queue at the level of parks,
  replays and leaves. Wake-ups, the arbiter's replay turn and the class
  release are checked only by the bound assertions in top-level tests.
* A poisoned fill that memory also fails is run only in
  ``poison_wb_error``, once with SLVERR and once with DECERR, each time with
  one read waiting and no merged write.

Home node
---------

The home node's tests all pass, in Verilator and in the event simulator, so
none of them is listed as a failing test. Every test ends by comparing the
event counters with the reference model.

Not done yet:

* A top-level test of ``ERR_SRSP_DIRTY_TWICE``. Every snoop of a unique
  line has one target, so the ports cannot produce a second dirty response
  that counts, and only the snoop unit's testbench exercises it. The other
  protocol errors (unexpected and duplicate snoop responses, dirty data for
  a Shared line, unexpected CompAcks) are covered by ``hn_protocol_errors``.
* Layout and equivalence checks of the home node, its gate-level run, and
  formal proofs of its rules other than the memory manager's port rules
  (Verification plan, Formal, Home node memory manager). The full-size home
  node is synthesized (``make synth-hn``) and meets 2.78 ns by the estimate
  with 51.5 ps to spare.

Weaknesses:

* Filter errors are injected only with one request at a time, so no test
  plants one under random traffic or in a set that a waiting request looks
  up again. Counter saturation at 0xFFFFFFFF is not reached by any test.
* The Murphi models are cut down to run in under five minutes: the message
  model stops at four requests and two stores per line and has no byte
  strobes, errors, classes or tracker limits, and the pipeline model has
  three requests, one set, a one-entry BIB and request kinds instead of the
  full decision table, so the reservation rule for lookups of other sets
  and the class quotas are not model-checked (Protocol models, Home node
  models).
* The bounds of the reservation are stated per holder (Bounded waits in the
  specification). A request waits for at most 63 older requests to hold the
  reservation before it, but the time each holder keeps it depends on snoop
  responses and the slice, so no bound in cycles is stated for the general
  case. The tests measure the wait of their own patterns.
* No liveness property of the memory manager is proved. An access is not
  always presented when its room bit is high for two cycles in a row
  infinitely often, because a read chosen in the second cycle of such a
  window goes back to wait when its bit falls in the third, and another
  read can take the first cycle every time (``c_ar_missed_thrice``). Only
  the bounded wait is proved: presentation within ``HN_TRK + 1`` cycles
  with the room bit high and the port free, ``HN_SLOTS + 1`` for writes
  with the W channel keeping up.
* The memory manager's cover and ``bmc`` tasks, and the planted faults, ran
  at 4 tracker and 2 BIB slots only. The fault that ignores the W queue's
  room cannot show there and was found at 8 and 4 slots. The full-size
  proof (``make formal-hn-long``) runs outside CI.
* The memory manager proof assumes that a read and a write of one slot that
  are live together carry the same line and class. No simulation checker
  asserts this, though it holds whenever a slot has one slice access at a
  time, as the specification requires.
* The home node's test builds are compiled without C++ optimization, to
  keep them short in CI. Their tests run about three times slower for it.
  In CI only the full-size one is built, because the ``SET_W`` 2 tests run
  on the coverage build. The testbench of the home node in front of the
  slice is compiled without optimization too.
* The unit testbenches of ``dv/hn/unit`` run with ``make unit``, outside CI.
* The retire test, ``hn_retire_timing``, times each retire with no other
  transaction of its class active and no other retire near it, so a
  retire that waits behind others (one retire a cycle) is not timed in
  cycles. The lookup of a request that waits for its line cannot be seen at
  the ports, and the test checks only that its slice read comes after the
  retire cycle. A lookup one cycle early passes that check unless its read
  goes out in the same cycle.
* Found by reading the register file, not run: an APB access whose setup
  phase falls in the last cycle of a reset and whose access phase follows
  it would complete with the error flag cleared by the reset, so a write
  that should be refused completes without PSLVERR. An APB requester is
  idle in reset, so no test presents it.
* The fallen room bit test ``hn_port_idle`` keeps ARREADY and AWREADY
  high, so every valid cycle it sees is a new presentation. A fallen bit
  next to an access that is held for its handshake is only reached at
  random in ``hn_room_drop``. The specification gives no bound on how soon a
  lone waiting access is chosen once its bit is high, so the test allows 20
  cycles. It always saw the access in the second high cycle.
* The count of checked loads printed at the end of a test leaves out
  ReadOnce data, which is compared with the stores since the request but not
  counted, so ``hn_port_idle`` prints zero.
