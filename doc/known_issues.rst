Known issues
============

Every test that fails, every feature not built yet and every weakness found
so far is listed here with its reason. The test runner reads the test
entries (a test name in literal quotes) and reports those tests as known
failures instead of failing the run.

Failing tests
-------------

None at present.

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
