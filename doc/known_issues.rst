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

The replay test ``replay_room_mshr`` fails on one rule. Read R1 of class B
waits for a buffer entry that holds only a bypassed write. When the entry
gets its B, class B is at its MSHR maximum of 1 (its one miss held at
memory) and the four limit entries are taken by four other classes at their
maximum, so R1 keeps its entry and waits for a limit entry. A new miss of
class B is then presented, and memory lets class B's held fill go. The
specification gives the freed MSHR to the oldest waiting miss of the class
that needs one, which is R1, but the new miss completes its lookup (a
bypass) seven cycles after the fill's install and takes the MSHR, while R1
still waits. R1 completes only once a limit entry has freed and the new
miss's own fill has come back. Line order and data are right. In
``replay_room_mshr.limit_first`` R1 is back in the limit part by the time
its class frees, and there it keeps the MSHR, so that variant passes.

* ``replay_room_mshr``: class B's new miss completes its lookup in cycle
  1666 (seed 120 in Verilator), after its held fill's install in cycle
  1659, while R1 has waited since cycle 1256 and completes in cycle 1971

Mutants
-------

Every mutant in the runs is killed or proved equivalent, apart from one
waived with its reason in ``doc/mutants.rst`` (m33).

Features not built yet
----------------------

None. Every feature of the specification is in the RTL.

Weaknesses
----------

* The isolation target is met at the protected load the specification
  states and missed above it (see the failing tests). The tag pipeline
  serves one lookup a cycle, and a streaming class spends two slots per
  miss.
* The synthesis estimate of the full slice meets 2.78 ns with only 2.4 ps to
  spare (``make synth``), on the MSHR quota path from the reserve registers
  to ``alloc_ok``. Before repair of wide nets the worst slack is -1,716 ps.
  The full slice has not been laid out, only the 128 KiB build unit by unit.
* Two proofs that the release needs are not written: that every accepted
  request is answered exactly once and in per-ID order at the slice's
  ports, and that a line is in at most one way and one MSHR. Both are
  checked in simulation only (the scoreboard and the bound checkers).
* The equivalence checker found an array read in ``atc_frontend`` and one
  in ``atc_mshr`` whose index can pass the end of the array, which reads as
  x in the RTL. Both routed netlists were proved with that x free. No test
  has shown such a read steering a result, but the reads have not been
  traced to a guard.
* The register unit bench (``dv/unit/regs``) is run by hand, like the other
  unit benches, and not by ``make test``.
* While a waiting request of one class that met its class limit keeps its
  entry, up to eight entries can wait on class limits (the specification
  allows it, so that per-line order holds). A request of another class that
  must wait can then find the queue full and go back to its class queue.
* The tag pipeline testbench models the replay queue at the level of parks,
  replays and leaves. Wake-ups, the arbiter's replay turn and the class
  release are checked only by the bound assertions in top-level tests.
