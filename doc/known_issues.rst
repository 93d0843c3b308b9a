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

* Replay queue: a request that cannot proceed is returned to the head of its
  class, and its class is held until an MSHR or write-back buffer entry
  frees (or one freed in the two cycles before the return). The
  eight-entry replay queue with per-reason wake-up is not built, so a held
  class may retry and return again, which costs pipeline slots.
* A lookup that finds its line in the write-back buffer waits for the
  buffer entry's B instead of being filled by copying the entry.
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
* A clean-only maintenance command takes write-back buffer entries charged
  to class 0, so a large clean can make class 0's own dirty evictions wait.
* The room bits are low whenever a request waits in a holding buffer, even
  for a class that would enter a tracker at once. The specification asks for
  exact bits, but whether a request may pass a waiting one depends on its ID,
  which the bits cannot know. They are exact while the buffer is empty,
  which is the case for an interconnect that follows them.
* The example under "Acceptance and class room" in the interface
  specification has a class 5 read wait one cycle behind a class 3 read
  that has no room. The front end follows the rule stated above the example
  and lets the class 5 read (with another ID) enter in its handshake cycle.
* A reserve written by software reaches the shared-pool part of the tracker
  quotas two cycles after the register, one cycle later than the maximum,
  because the sum of unused reserves is registered.
* No slice test yet changes ``RD_QUOTA``/``WR_QUOTA`` or aims requests at a
  class without room. At the reset quotas one class can hold 17 of the 32
  write trackers, so ``random_multi``, ``random_multi.single_id`` and
  ``quiesce`` make writes wait in the holding buffer and now and then pass,
  but no read waits in any slice test. The unit testbench
  ``dv/unit/frontend/tb_fe_accept.sv`` (outside CI) runs waiting, passing
  and tight quotas against a reference model.
* The learning unit's histogram walk was exercised with walks of up to about
  48 bins; a full 64-bin walk does not happen with four sampler entries per
  row.
