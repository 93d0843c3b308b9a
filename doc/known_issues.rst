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

Proofs
------

* ``formal.wbb.cover``: the write-back buffer's cover of a held-back
  same-line pair is reached only at step 5, after about four minutes, close
  to the task's 300 s limit, so the task can fail on a loaded machine. The
  bounded check ``formal.wbb.bmc`` (depth 5) ends before such a pair can
  form, so it says little about line order yet, and the unbounded proof did
  not close.

Mutants
-------

Of the 30 drawn mutants (deliberate test bugs applied to copies, listed in
``doc/mutants.rst``), 25 are killed and 5 survive, so ``make mutants`` fails
and is not part of CI yet.

* m02: every read counts as a corrected ECC error; no test expects
  ``ECC_CORR`` to stay at zero on clean reads.
* m04: a default of the install-bypass flag; equivalent by reading, not yet
  proved.
* m08: the class arbiter turns into fixed priority; no test bounds how long
  a requesting class waits for a grant.
* m11: a changed condition in the sweep counter; equivalent by reading at
  the drawn commit, not yet proved, and the later state sweep adds cases.
* m30: the response scheduler may answer one tracker again before the ones
  above it; the order between IDs is free, so only a fairness bound could
  catch it.

Features not built yet
----------------------

* Copies from the write-back buffer: the tag pipeline takes the copy
  decision, but the top level still builds it with ``WBB_COPY`` 0 until the
  buffer's copy path is connected, so a lookup that finds its line in the
  buffer parks until the newest entry of the line has its B. The copy
  decision is checked only by the tag pipeline testbench so far.
* Per-class read and write tracker reserves and per-class credits at the
  port (second review, case 5). A class with many misses queued can hold
  most of the 64 read trackers, and other classes then wait at ARREADY.
* Layout (``make pnr``) and the equivalence check of a routed netlist have
  not been run.

Weaknesses
----------

* The isolation target is met only while the protected class leaves room in
  the pipeline (see the failing tests above). The tag pipeline serves one
  lookup a cycle, and a streaming class spends two slots per miss.
* The synthesis estimate of the full slice meets 2.78 ns with 57 ps to
  spare (``make synth``); before repair of wide nets the worst slack is
  -391 ps, so layout may find violations.
* A replay that needs a limit park while the limit part of the replay queue
  is full keeps its entry, uncounted in the limit part, instead of going
  back to its class queue, so that the requests parked behind it on its line
  keep their order. Up to eight entries can then wait on class limits.
* The tag pipeline testbench models the replay queue at the level of parks,
  replays and leaves. Wake-ups, the arbiter's replay turn and the class
  release are checked only by the bound assertions in top-level tests.
* A clean-only maintenance command takes write-back buffer entries charged
  to class 0, so a large clean can make class 0's own dirty evictions wait.
* The learning unit's histogram walk was exercised with walks of up to about
  48 bins; a full 64-bin walk does not happen with four sampler entries per
  row.
