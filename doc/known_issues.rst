Known issues
============

Every test that fails, every feature not built yet and every weakness found
so far is listed here with its reason. The test runner reads the test
entries (a test name in literal quotes) and reports those tests as known
failures instead of failing the run.

Failing tests
-------------

The isolation tests now run the requester as an interconnect that honours
the room bits. The streamer presents whenever its class has room, the
protected class reserves 8 read trackers, and latency is measured from the
first ARVALID. In this build the room outputs are high for every class
whenever the port accepts and the tracker quota registers are refused, so
every variant fails on the refused quota writes and the room check. With
the protected reads at one every three cycles (``_light``) the p99 from
ARVALID was 13 to 15 cycles behind a read streamer and 8 to 9 behind the
write streamer. At gaps of 0 to 3 cycles it was 13 to 15 cycles behind a
read streamer, because the protected reads waited 3,460 to 5,892 cycles in
the requester behind a streamer request that was held at ARREADY, and 129
cycles behind the write streamer. The specification expects that load to
overrun the pipeline, so those variants are expected to keep failing.

* ``isolation.lru``: quota writes refused; p99 15 cycles from ARVALID,
  protected reads held up to 5,838 cycles before ARVALID
* ``isolation.drrip``: quota writes refused; p99 15 cycles, held up to 5,880
  cycles before ARVALID
* ``isolation.pdp``: quota writes refused; p99 14 cycles, held up to 5,892
  cycles before ARVALID
* ``isolation.lru_max30``: quota writes refused; p99 13 cycles, held up to
  3,555 cycles before ARVALID
* ``isolation.drrip_max30``: quota writes refused; p99 14 cycles, held up to
  3,539 cycles before ARVALID
* ``isolation.pdp_max30``: quota writes refused; p99 14 cycles, held up to
  3,460 cycles before ARVALID
* ``isolation.lru_writes``: quota writes refused; p99 129 cycles, limit 16
* ``isolation.drrip_writes``: quota writes refused; p99 129 cycles, limit 16
* ``isolation.pdp_writes``: quota writes refused; p99 129 cycles, limit 16
* ``isolation.lru_light``: quota writes refused and room bits high for a
  class at its tracker limit; p99 14 cycles
* ``isolation.drrip_light``: as ``isolation.lru_light``; p99 15 cycles
* ``isolation.pdp_light``: as ``isolation.lru_light``; p99 15 cycles
* ``isolation.lru_max30_light``: as ``isolation.lru_light``; p99 14 cycles
* ``isolation.drrip_max30_light``: as ``isolation.lru_light``; p99 13 cycles
* ``isolation.pdp_max30_light``: as ``isolation.lru_light``; p99 14 cycles
* ``isolation.lru_writes_light``: as ``isolation.lru_light``; p99 9 cycles
* ``isolation.drrip_writes_light``: as ``isolation.lru_light``; p99 9 cycles
* ``isolation.pdp_writes_light``: as ``isolation.lru_light``; p99 8 cycles

The tests below were written for the rebuilt sampler (16 slots per sampled
set and class), the ``PDP_PD`` registers and the maintenance partition of the
write-back buffer. The RTL they were run on still has the four-entry sampler,
no ``PDP_PD`` register (its reads are answered PSLVERR) and cleans charged to
class 0, so they fail there. They have not yet been run on the rebuilt
learning unit and buffer.

* ``policy_exact.pdp``: at SET_W 7 the sampler learns another PD than the
  model at the end of epoch 1 and the next victims differ
* ``pdp_switch``: ``PDP_PD`` reads are refused, and the four-entry sampler
  cannot see the loop of 12 lines, so the PD and then the victims differ
* ``pdp_loop.lines12``: ``PDP_PD`` reads are refused (every lookup matched)
* ``pdp_loop.lines24``: the four-entry sampler cannot see distance 24, so
  the PD and the following victims and bypasses differ
* ``pdp_loop.lines40``: as ``pdp_loop.lines24`` at distance 40
* ``pdp_b2b``: ``PDP_PD`` reads are refused, and the four-entry sampler
  learns other PDs, so victims differ from the scoreboard's
* ``repl_loop.pdp``: ``PDP_PD`` reads are refused (every lookup matched,
  66.7 % hits from pass 4)
* ``maint_partition``: ``WB_CAP`` resets to 8 and ``WB_MAINT`` is refused,
  and the clean, charged to class 0 at its cap, writes back nothing while
  the streamers run and never completes

The tests below check the tracker quotas, the room outputs, the replay
queue and the write-back buffer copy, which this build does not have yet.
Each fails for that reason.

* ``regs``: WB_CAP resets to 8 and accepts 8, the specification gives reset
  7 and refuses ``2 * WB_CAP + WB_MAINT`` above 16
* ``regs_limits``: WB_MAINT, RD_QUOTA, WR_QUOTA and PDP_PD read zero with
  PSLVERR
* ``room_tracker_quota``: RD_QUOTA writes refused, a class with MAX 5 holds
  12 read trackers, room high for a class at its limit
* ``room_hits_beside_misses``: a hit waits 302 cycles at ARREADY while the
  missing class holds the trackers (second review case 5)
* ``room_ignored``: the fourth request is accepted about 490 cycles before
  any read of the full class completes
* ``room_ready_registered``: tracker quota writes refused, room high for
  the class at its limit, and READY high after two more requests of that
  class, which should fill the holding buffers. READY and room held steady
  through every cycle of changing requests.
* ``replay_hits_pass``: hits of a class waiting for an MSHR are answered
  only after the waiting miss, about 600 cycles after ARVALID
* ``replay_line_order``: requests waiting for one line complete their
  lookups out of acceptance order
* ``replay_class_held``: a held-back miss of a class at MSHR MAX 1 completes
  before an older parked miss of that class
* ``wbb_copy_poll``: the first poll of an evicted dirty line waits for the
  stalled B, and the watchdog ends the test
* ``wbb_clean_cap1``: WB_MAINT refused, a read of a dirty line in the buffer
  waits for B
* ``corner_wbb_read``: polls of a dirty buffered line wait for its B instead
  of copying the entry
* ``second_review_wbb_pair``: a read behind a dirty eviction waits for B
  instead of copying, and a zero-mask write to a buffered line merges
  instead of bypassing
* ``random_multi.room``: tracker quota writes refused and room bits high
  for classes at their limit
* ``random_multi.room_single_id``: as ``random_multi.room``
* ``random_multi.room_ignored``: tracker quota writes refused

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
* The register unit bench (``dv/unit/regs``) is run by hand, like the other
  unit benches, and not by ``make test``.
* The learning unit testbench (``dv/unit/learn/tb_learn.sv``) models the
  16-slot sampler and fails on the four-entry sampler of this RTL at the
  first PDP epoch whose PD differs. It is not part of ``make test``.
* A replay that needs a limit park while the limit part of the replay queue
  is full keeps its entry, uncounted in the limit part, instead of going
  back to its class queue, so that the requests parked behind it on its line
  keep their order. Up to eight entries can then wait on class limits.
* The tag pipeline testbench models the replay queue at the level of parks,
  replays and leaves. Wake-ups, the arbiter's replay turn and the class
  release are checked only by the bound assertions in top-level tests.
