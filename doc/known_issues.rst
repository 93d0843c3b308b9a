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

The write-back buffer now keeps a partition of ``WB_MAINT`` entries for
maintenance cleans and answers ``wbb_maint_ok``, but the tag pipeline still
admits a clean against ``wbb_alloc_ok`` of the clean's class, so a clean can
take an entry while maintenance already holds its partition. The buffer's
checker asserts the partition at every allocation.

* ``maint_range``: a clean takes a buffer entry beyond ``WB_MAINT``
  (``a_alloc_maint_partition``) until the tag pipeline checks ``wbb_maint_ok``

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
* A lookup that finds its line in the write-back buffer waits until the
  entry leaves instead of being filled by copying it. The MSHR file and the
  buffer carry out the copy, but the tag pipeline does not raise
  ``s3_copy`` yet and drives ``s2_tag_hit`` low, so every lookup that
  matches an entry, hits included, holds it for its two cycles in S2 and
  S3.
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
* The maintenance engine takes ``wbb_valid`` as the set of buffer entries
  that still owe a B. An entry can now stay valid after its B while a copy or
  a lookup holds it, and if the engine's snapshot falls in that window it
  waits for a B that has already come. The buffer offers ``wbb_unacked``
  (entries without their B) for the snapshot, which the engine does not use
  yet.
* The learning unit's histogram walk was exercised with walks of up to about
  48 bins; a full 64-bin walk does not happen with four sampler entries per
  row.
