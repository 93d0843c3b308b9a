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

Mutants
-------

Every mutant in the runs is killed or proved equivalent, apart from the two
waived with their reasons in ``doc/mutants.rst`` (m33 and m44).

Features not built yet
----------------------

None. Every feature of the specification is in the RTL.

Weaknesses
----------

* The isolation target is met at the protected load the specification
  states and missed above it (see the failing tests). The tag pipeline
  serves one lookup a cycle, and a streaming class spends two slots per
  miss.
* The synthesis estimate of the full slice meets 2.78 ns with only 25.7 ps
  to spare (``make synth``), on the read tracker quota path from the class
  counts to the registered reserve sum. The MSHR quota path to ``alloc_ok``
  follows at 36.6 ps. Before repair of wide nets the worst slack is -1,576 ps.
  The full slice has not been laid out, only the 128 KiB build unit by unit.
* Two proofs that the release needs are not written: that every accepted
  request is answered exactly once and in per-ID order at the slice's
  ports, and that a line is in at most one way and one MSHR. Both are
  checked in simulation only (the scoreboard and the bound checkers).
* The register unit bench (``dv/unit/regs``) is run by hand, like the other
  unit benches, and not by ``make test``.
* The replay queue departs from the specification in one case. A replay
  that needs a limit park while the limit part of the queue is full keeps
  its entry, uncounted in the limit part, instead of going back to its class
  queue, so that the requests parked behind it on its line keep their order.
  Up to eight entries can then wait on class limits, where the
  specification allows four. Other classes still make progress, because
  those entries leave as their own class's MSHRs and buffer entries free,
  but a request of another class that must park may find the queue full and
  go back to its class queue meanwhile.
* The tag pipeline testbench models the replay queue at the level of parks,
  replays and leaves. Wake-ups, the arbiter's replay turn and the class
  release are checked only by the bound assertions in top-level tests.
