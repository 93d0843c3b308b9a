Known issues
============

Every test that fails, every feature not built yet and every weakness found
so far is listed here with its reason. The test runner reads the test
entries (a test name in literal quotes) and reports those tests as known
failures instead of failing the run.

Failing tests
-------------

The isolation target is missed when the protected class offers a read about
every 1.5 cycles (gaps of 0 to 3 cycles, 0.67 lookups a cycle). Together with
the streamer's lookups and installs this asks for more than the one lookup a
cycle that the tag pipeline serves, so the protected class's queue grows and
its 99th-percentile latency reaches 87 to 119 cycles (``make test``). At one
read every two cycles the 99th percentile is 21 cycles. At one read every
three cycles (the ``_light`` variants) it is 9 to 11 cycles and every variant
passes, with equal hit counts in all of them.

* ``isolation.lru``: p99 87 cycles at 0.67 protected lookups a cycle, limit 16
* ``isolation.drrip``: same load as ``isolation.lru``, p99 above 16 cycles
* ``isolation.pdp``: same load, p99 87 cycles
* ``isolation.lru_max30``: same load with the streamer at MAX 30, p99 92 cycles
* ``isolation.drrip_max30``: same load with the streamer at MAX 30, p99 above 16 cycles
* ``isolation.pdp_max30``: same load with the streamer at MAX 30, p99 above 16 cycles
* ``isolation.lru_writes``: same load against a full-line write streamer, p99 119 cycles
* ``isolation.drrip_writes``: same load against a full-line write streamer, p99 above 16 cycles
* ``isolation.pdp_writes``: same load against a full-line write streamer, p99 above 16 cycles

Features not built yet
----------------------

* Replay queue: a request that cannot proceed is returned to the head of its
  class and its class is held until an MSHR or write-back buffer entry frees.
  The eight-entry replay queue with per-reason wake-up is not built.
* Poison table, maintenance (clean and invalidate), quiesce and the policy
  mode change with its state reset.
* Per-class read and write tracker reserves (second review, case 5).

Weaknesses
----------

None recorded yet.
