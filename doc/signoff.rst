Sign-off
========

Two make targets back the sign-off of the RTL on top of the self-checking
tests. ``make coverage`` measures which lines and branches of ``rtl/*.v`` the
top-level tests reach and whether the cover points of the Verification plan
are hit. ``make formal`` proves the ordering rules of the front end trackers
and of the write-back buffer and the round-robin bounds of the schedulers,
and checks the line placement rules of the tag pipeline and the MSHR file to
a bounded depth, with SymbiYosys. Both targets live in their own
make includes, ``dv/coverage/coverage.mk`` and ``dv/formal/formal.mk``.

Three more targets sign off the netlist, outside CI. ``make pnr`` lays out
the 128 KiB build and checks its routes and timing, ``make equiv`` proves each
routed netlist equal to its RTL, and ``make gls`` runs a top-level test on the
synthesized slice from unknown state. ``make pnr`` runs the other two as
well. They are described at the end of this document.

Coverage
--------

The target measures the slice and the home node apart, as ``make
coverage-slice`` and ``make coverage-hn``. Each block has its own coverage
build, test list, data, report and cover points, under
``build/coverage/slice`` and ``build/coverage/hn``, so ``make -j2 coverage``
builds and runs the two side by side. ``make coverage`` runs both blocks
through ``make -k``, so that a block that fails does not stop the other's
report, and it fails when either block does. Each build is the block's top-level
testbench compiled with Verilator ``--coverage-line --coverage-user``, with
the block's cover module added.

``make test`` runs the block's tests of that size on the coverage build, so
in CI each of them runs once in Verilator and leaves its data file. The
test runner writes ``run.json`` beside the data, with each test's command,
result and log, the SHA-256 of the binary that ran it and that of the data
file it left. ``dv/coverage/run.py`` takes that data only when the record
holds every test of the current list at that size, with the same plusargs
and command, and both digests still match the files. Otherwise it says why
and runs the list itself with the same runner and plusargs, so ``make
coverage`` also works on its own. An edit to the RTL or the testbench
rebuilds the binary, and a new binary sends the list back to run. A test
that failed in the recorded run fails the coverage target as well, unless
the known-issues list names it. The data files are then merged with
``verilator_coverage --write``, and ``run.py`` reads the merged file itself.

==========  ===============  ==========================  =====================
Block       Build            Files counted               Tests
==========  ===============  ==========================  =====================
slice       ``tb_slc``,      the files of                ``dv/tests/list.txt``
            ``SET_W`` 7      ``rtl/atc_slc.f``           at ``SET_W`` 7
home node   ``tb_hn``,       ``rtl/atc_hn*.v``           ``dv/hn/tests/list.txt``
            ``SET_W`` 2                                  at ``SET_W`` 2
==========  ===============  ==========================  =====================

Tests of another size run on the plain test builds in ``make test`` and are
not measured. When ``run.py`` runs a list itself, it names them as skipped:
the slice's ``random_multi.full_size`` and ``regs.full_size``, and the home
node's ``hn_smoke.full_size`` and ``hn_random.full_size``. A slice coverage
build took over eight minutes with three jobs, and with both sizes measured
the full-size tests added no line, branch or cover point. The home node's
evaluation code is compiled at ``-O1`` and the rest at ``-O0``, where its
test build has ``-O0`` throughout. That doubles the build time (7.6
processor minutes instead of 3.4) and makes the tests five times faster
(``hn_perf_cmp`` in 12 s instead of 62 s). Since ``make test`` runs the
``SET_W`` 2 tests on this build, no target makes the ``-O0`` test build of
that size any more. The files that both blocks use
(the RAM, SECDED, holding buffer and quota modules) are counted with the
slice only.

Verilator places line points on procedural blocks only, so continuous
assignments and instances are not counted, and a file of pure wiring
(``atc_slc.v``, ``atc_hn.v``) has no points. A block point covers the source
lines named in its record, and we count a line as hit when a block
containing it ran. Branch points are the ``if``/``else`` arms, ``case``
items and ``?:`` arms that Verilator records with ``--coverage-line``. The
testbench, checkers and models are left out of the figures. Per-instance
counters are not used, so a line is hit when any instance of its module ran
it. Note that a combinational block runs whenever one of its inputs changes,
so a line of one can count as hit in a cycle whose result nobody uses.

Each block fails on its own when any of its tests fails, when a file with
procedural code has no data, when a record of the data file cannot be
parsed, when its total of lines or of branches is below 90 %, or when one of
its cover points is missed. The missed lines and branch points of each file
are written to ``uncovered.txt`` in the block's folder.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as
``file:line reason`` or ``file:/regex/ reason``, and a rule applies to the
block that counts its file. A pattern that matches nothing, or a file that
does not exist, is an error. One rule is used. It takes out the two
saturating counter lines of ``atc_hn_regs.v`` (``ERR_COUNT`` and
``ECC_CORR``), whose saturated arm needs 4,294,967,295 events, since a
write can only clear a counter.

Cover points
~~~~~~~~~~~~

The slice's cover points are ``cover property`` statements in
``dv/checkers/atc_cover.sv``, bound into ``atc_slc`` and written on the S3
bus, apart from one that reads the replay queue's count of limit entries.
Verilator merges cover statements that share a source line, so each
statement has a line of its own. The table below lists them. The home
node's points are in ``dv/hn/checkers/atc_hn_cover.sv`` and are listed in
the Verification plan, section Home node, Cover points. A block's report
counts only the points of its own cover module, a ``cover property`` by its
label and a covergroup bin by its name in the group.

=========================  ===================================================
Group                      Cover points
=========================  ===================================================
Reads by outcome           hit, allocate, merge, bypass, return
Writes by outcome          hit, allocate, merge, full write, bypass, return
Installs                   clean, dirty (merged write bytes), bypass MSHR,
                           fill error, and an init sweep row
Evictions                  clean and dirty victim of an allocation, clean and
                           dirty victim of a full write
Back-to-back lookups       same set on another line, same line, two writes to
                           one line (not returned)
Replay queue               a park for each reason (MSHR, partial buffer entry,
                           bypass write, buffer cap, line), a return to the
                           class queue, a replay that parks again, a replay
                           that completes, more than four limit entries
Buffer copies              a miss filled by a copy from the write-back buffer
Classes                    a read or write lookup of each of the 16 classes
=========================  ===================================================

Slice results
~~~~~~~~~~~~~

Measured with ``make coverage`` in CI's way (a clean clone, ``bash
.ci/run``) at commit 6a36c52. All 88 tests of the list passed and the 9
listed isolation tests failed as listed.

========================  ===============  ===============
File                      Lines            Branches
========================  ===============  ===============
atc_ram_1r1w.v            1/1              4/4
atc_ram_1rw.v             1/1              4/4
atc_secded_enc.v          3/3              none
atc_secded_dec.v          12/12            none
atc_fe_order.v            45/45            14/14
atc_fe_classq.v           14/14            8/8
atc_fe_arb.v              109/109          34/34
atc_fe_hold.v             42/42            12/12
atc_quota_terms.v         20/20            2/2
atc_fe_quota.v            51/51            8/8
atc_frontend.v            52/52            44/44
atc_repl.v                138/138          38/38
atc_learn_sampler.v       67/67            14/14
atc_learn_hist.v          92/92            33/34
atc_learn.v               57/88            18/18
atc_tag_decide.v          69/69            6/6
atc_tagpipe.v             163/163          100/100
atc_mshr_entry.v          27/27            22/22
atc_mshr_queue.v          6/6              6/6
atc_mshr.v                116/117          38/38
atc_dwq.v                 16/16            10/10
atc_data.v                125/125          48/48
atc_wbb.v                 122/122          50/50
atc_memif.v               82/82            28/28
atc_resp.v                108/108          48/48
atc_regs_counters.v       18/18            6/6
atc_regs_quota.v          9/9              4/4
atc_regs.v                151/151          30/30
atc_maint.v               31/31            32/32
atc_replay.v              112/112          26/26
atc_slc.v                 no               code
Total                     1859/1891 98.3%  687/688 99.9%
========================  ===============  ===============

All 49 cover points were hit. The learning unit is the weakest file (65 % of
its lines). Its case table of ageing thresholds has entries for protecting
distances that traffic through the ports does not reach in the test list;
the missed lines were not traced one by one. No exclusion applies to the
slice, so the file counts in full.

After the long runs moved to ``dv/tests/long.txt``, ``make coverage
JOBS=3`` ran the 83 tests of the list, the two full-size tests among them.
It measured 1858 of 1891 lines (98.3 %), 687 of 688 branches and all 49
cover points, and the totals stayed the same when the data of the two
full-size tests was left out, as the target now does. The one line fewer
than in the table is in ``atc_learn.v`` (56 of 88) and was reached only by
a test that moved. We have not traced which. The ``bash .ci/run`` at commit
c02df3c (six cores) measured the same: 1858 of 1891 lines, 687 of 688
branches and 49 of 49 cover points over 84 tests, of which
``repl_scan.drrip_shuffled`` failed as listed, and so did the one at
7278d8f (two cores), from the data that ``make test`` left.

On two cores, ``make coverage`` at 6e4f583, which ran both lists itself, and
at 5a30dca, which merged the data of ``make test``, gave the same figures
for both blocks, the same missed lines and branches, and merged data files
with the same points and counts.

Home node results
~~~~~~~~~~~~~~~~~

Measured by ``make coverage`` in ``bash .ci/run`` (a clean clone with an
empty HOME, two cores, commit 7278d8f), over the 52 tests of the ``SET_W`` 2
build, from the data that ``make test`` left. The three full-size tests of the list are skipped. The
slice's figures are those of the table above, with all 49 of its points
hit.

==========================  ===============  ===============
File                        Lines            Branches
==========================  ===============  ===============
atc_hn_intake.v             11/11            6/6
atc_hn_issue.v              25/25            18/18
atc_hn_resv.v               15/15            8/8
atc_hn_tracker.v            135/135          24/24
atc_hn_decide.v             89/89            14/14
atc_hn_pipe.v               191/191          40/40
atc_hn_bib.v                39/39            20/20
atc_hn_snoop.v              42/42            40/40
atc_hn_memif.v              49/49            81/82
atc_hn_cmp.v                15/15            16/16
atc_hn_dbuf.v               19/19            8/8
atc_hn_regs_counters.v      20/20            8/8
atc_hn_regs.v               82/82            22/22
atc_hn.v                    no               code
Total                       732/732 100.0%   305/306 99.7%
==========================  ===============  ===============

The one branch no test takes is the memory manager's AW pointer wrap after
slot 79. It needs a write of BIB entry 15 that waits in the write table,
because AWREADY or its class's room bit is low, while other writes wait
too. Every one of the 105 cover points is hit. Three of them needed tests of
their own: ``hn_room_quota.all_classes`` brings every class to its tracker
maximum, ``hn_random.upgrade_owned`` is a second random seed that reaches an
Upgrade of a line the filter holds unique at the requester, and the BIB
points (full, park, wake-up, reservation) come from ``hn_bounded_wait.*``
and ``hn_bib_quota``.

``hn_bib_two_frees`` does not reach the case of design review H7 inside the
BIB, although it lines up the B and the last snoop response at the ports.
The snoop unit hands a response to the BIB two cycles after its handshake,
and the memory manager hands over a B in its handshake cycle, so the two
entries finish two cycles apart. ``cov_h7_two_finish_parked`` is hit by
``hn_random.few_lines`` and ``hn_reset_busy``. The test should let the B come two cycles after the response.

Formal
------

Each proof has a formal top in ``dv/formal`` that instantiates the unit, and a
property module (``atc_<unit>_prop``) that keeps a ghost copy of every entry
built from the unit's ports alone. The property module is written once and
compiled two ways through the macros of ``dv/formal/atc_fv_defs.svh``. Under
``FORMAL`` every property is an immediate ``assert`` or ``assume`` in a
clocked block, which is what Yosys ``read_slang`` takes. In simulation the same
expressions are concurrent assertions with ``disable iff (!rst_n)``, and the
module is bound into every instance of its unit. An assumption of the proof
(what the neighbours must do) is then an assertion on the neighbours, so the
tests check that the proof's environment is the real one. The simulation
builds of ``make coverage`` compile both property modules through
``dv/coverage/cover.f``, and all 26 tests pass with them.

Each formal top starts in reset and has cover statements that show the
interesting states are reachable, so that a proof cannot pass on an empty
state space. The cover task of each unit must reach all of them.

Order structure of the front end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``atc_fe_order`` is proved at 4 entries, 2 IDs and 2 lines with
``PASS_ORDER`` set (the write tracker's configuration, which contains the read
tracker's). The unit has size parameters, so the proof is unbounded
(k-induction, depth 3). To let the induction close, the formal top adds
lemmas that tie every link register of the unit (tails, successors, pass
chain, passed flags) to the ghost age order by hierarchical reference. The
lemmas are proved along with the properties.

=====================  ======================================================
Property               Meaning
=====================  ======================================================
``fo_valid``           The valid entries are exactly those allocated and not
                       yet sent
``fo_free``            The free index is an entry that is not valid, and it is
                       offered whenever one exists
``fo_head``            An entry is head exactly when no older valid entry has
                       its ID
``fo_ordered``         A write is ordered exactly when no older valid write of
                       its ID and line, outside the error path, has not passed
                       S3
``fo_alloc_free``      Assumed: allocation only while a free entry is offered
``fo_sent_oldest``     Assumed: only the oldest entry of an ID is sent, so no
                       entry is freed twice
``fo_sent_passed``     Assumed: a write is answered only after it passed S3 or
                       took the error path
``fo_pass_once``       Assumed: an entry passes S3 once, and only if it is
                       valid and not on the error path
``fo_pass_ordered``    Assumed: only an ordered write passes S3
=====================  ======================================================

Schedulers
~~~~~~~~~~

The R and B schedulers of ``atc_resp`` and the class turns of ``atc_fe_arb``
are round-robin, so a requester that keeps requesting is served before any
other requester is served twice. With 64 read trackers a ready head entry
therefore waits at most 63 R grants, a write entry at most 31 B grants, and
a class at most 15 traffic grants (maintenance slots and cycles without a
grant come on top of that). Each scheduler is proved at its real size with
k-induction (depth 2, unbounded) in ``resp.sby`` and ``arb.sby``.

The same property module (``atc_rr_fair_prop``) serves all three. It
watches one requester, chosen freely at the start and then held, and keeps
a ghost mask of the others granted since the watched one began to wait. The
wait ends when it is granted or stops requesting. For the class arbiter a
wait also ends during the init sweep, which takes every slot by design. The
induction lemma (``atc_rr_fair_lemma``, formal only) ties the ghost mask to
the unit's pointer register: the pointer is a mask of the indices above the
last grant, and every index granted during the wait lies after the watched
one and no later than the last grant, going round.

Every input of the unit is free in these proofs, apart from reset in the
first cycle. The request vectors are taken from the unit
(``rd_ready_reg & rd_head``, ``wr_ready_reg & wr_head`` and ``cls_req``),
so the proofs hold for any traffic and say nothing about when an entry
becomes ready. In simulation ``dv/checkers/atc_progress_chk.sv`` binds one
copy of the property module for every entry and every class.

=====================  ======================================================
Property               Meaning
=====================  ======================================================
``rr_once``            No other requester is granted twice while the watched
                       one waits
``rr_bound``           The watched one waits at most N - 1 grants (63, 31 or
                       15)
``rr_lemma_*``         Formal only: pointer shape, span of the ghost mask and
                       its count
=====================  ======================================================

Sweep handshake of the register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The init and state sweeps of ``atc_regs`` offer one row at a time on the
maintenance request. A row that is not taken must be offered again
unchanged in the next cycle, so the sweep visits every row exactly once
however often the arbiter holds it back. A policy change withdraws the
request and starts the sweep again. ``atc_hold_prop`` states this for any
valid and ready pair, and ``regs.sby`` proves it on ``atc_regs`` at
``SET_W`` 7 with every input free (k-induction, depth 2, unbounded).

=====================  ======================================================
Property               Meaning
=====================  ======================================================
``hold_valid``         A request not taken is still valid in the next cycle
``hold_payload``       Its operation and line address are unchanged
=====================  ======================================================

In the slice the sweep is taken in every cycle, because the port is closed
while it runs, so simulation sees the rule hold without ever exercising it.
The proof is what covers it.

Write-back buffer
~~~~~~~~~~~~~~~~~

``atc_wbb`` takes its entry count and line address width as parameters, so
the proof runs at 4 entries and 4 lines (2-bit line addresses), which still
makes same-line pairs and chains. Two classes are enough to tell a class's
own entries from the others (``s3_cls`` is 0 or 1). The buffer RAM is
replaced by a stand-in with free read data (``atc_ram_1r1w_free.sv``)
because no property reads the data, and the data inputs are tied to zero.
The copy data itself is checked in simulation by ``atc_wbb_chk``.

The ghost keeps every entry's line, age order, issue, B and copy state, and
the requests in S2 and S3 that missed in the tags. It frees entries by the
release rule itself (one a cycle, lowest first), so ``wp_release`` states
both that no entry leaves early and that none stays longer than the rule
allows. abc pdr proves every property unbounded without added lemmas. The
bounded check (depth 9 from reset) reaches past step 7, where the cover task
first retires the younger entry of a same-line pair.

=====================  ======================================================
Property               Meaning
=====================  ======================================================
``wp_line_order``      No entry is offered downstream while an older entry of
                       its line has no B
``wp_issue_any``       A write-back is offered whenever some entry has its
                       data, has not been sent and waits on no older entry
``wp_issue_line``      The offered line is the line of the offered entry
``wp_issue_ready``     The offered entry has its data and was not yet sent
``wp_oldest_first``    No older entry is ready when an entry is offered
``wp_free``            The free index is an entry that is not valid
``wp_lookup_hit``      The S2 lookup hits exactly when a valid entry holds
                       the line
``wp_lookup_newest``   A lookup returns the newest entry of the line and
                       whether it holds a whole line
``wp_release``         The valid entries are exactly the ghost's: an entry
                       leaves only after its B, with no copy waiting or
                       starting and no tag-missing lookup of its line in S2
                       or S3, and then it leaves
``wp_copy_loaded``     A copy is granted only once the entry's data is
                       written
``wp_port_one``        The read port grants one side a cycle
``wp_port_beat``       A W beat is granted only when asked for
``wp_port_work``       The read port grants someone whenever a side asks
``wp_copy_fair``       A copy refused while it could go is granted next cycle
``wp_beat_fair``       A W beat refused is granted next cycle
``wp_class_ok``        ``wbb_alloc_ok`` of the S3 class is exactly the cap
                       and partition rule
``wp_maint_ok``        ``wbb_maint_ok`` is exactly the partition rule
``wp_alloc_free``      Assumed: S3 takes only a free entry
``wp_data_once``       Assumed: the data unit writes each entry once, after
                       it is taken
``wp_b_issued``        Assumed: a B arrives once, only for an entry that was
                       sent
``wp_copy_whole``      Assumed: S3 copies only from a valid whole entry with
                       no copy waiting
``wp_copy_asked``      Assumed: the MSHR file asks only for copies S3 started
``wp_copy_held``       Assumed: a refused copy request stays until granted
``wp_beat_held``       Assumed: a refused W beat read stays until granted
=====================  ======================================================

Port answers
~~~~~~~~~~~~

``ports.sby`` checks that the upstream port answers every accepted request
once and in per-ID order, on the front end and the responses unit with the
back end left free. It is bounded. Its properties, its back-end contract and
the simulation checker that asserts both are described in the Verification
plan, section Formal.

Home node memory manager
~~~~~~~~~~~~~~~~~~~~~~~~

``hn_memif.sby`` proves the port rules of the home node's memory manager by
k-induction at 4 tracker and 2 BIB slots, at 8 and 4, and at full size. Its
properties, assumptions, cover statements and planted faults are described
in the Verification plan, section Formal.

Lines in ways and MSHRs
~~~~~~~~~~~~~~~~~~~~~~~

The Interface specification (Lookups) says that a line is in at most one way
and in at most one MSHR, and that a way reserved for a pending fill is never
chosen as a victim. Both are decided in S3 from lookups made in S2 and
corrected for the operation one ahead, so ``lines.sby`` checks them on
``atc_tagpipe`` and ``atc_mshr`` together, wired as in the slice. The S3
decision, the row forwarding, the CAM corrections and the MSHR entries are
the RTL itself. The property module ``atc_lines_prop`` is the one bound into
every slice in simulation.

The tag and state RAMs are replaced by ``atc_ram_1r1w_rows.sv``, which keeps
the contents of rows 0 and 1 and reads free data elsewhere. The rows start
cleared, as the init sweep leaves them. Every line that is issued lies in
set 0 or 1, with a tag below 3 (``cam``) or below 2 (``rows`` and
``cover``), so the same line, two lines of one set and two sets all meet.
``SET_W`` is 36, which leaves a 3-bit tag. The logic is the same at every
``SET_W`` and only the widths of the tag and set fields change. At
``SET_W`` 6, the smallest that elaborates (the leader-set compare needs six
bits), the same check ran slower in the steps we compared, and the run time
is set mostly by the number of ways a victim may take (below). The line
data of the MSHRs and the write data are cut away because no property reads
them.

The environment is free apart from the assumptions below.

=====================  =====================================================
Assumption             Meaning
=====================  =====================================================
Reset                  In the first cycle only, and no row is written in it.
                       The rows are not reset, and a later reset would need
                       the init sweep, which is left out.
Operations             One a cycle: a read, a write, an install or a
                       maintenance lookup. No init row, which would clear
                       rows under pending MSHRs (the slice never does), and
                       no state row, which only touches replacement state.
Lines                  In set 0 or 1, with a tag below 3 or 2 (above)
Installs               Only of an entry that the MSHR file offers on
                       ``inst_req``, as the arbiter grants it. The install
                       is issued in its grant cycle, one cycle earlier than
                       in the slice.
MSHRs                  Allocations only into MSHRs 0 to 3, as a quota of four
                       would hold them. The quota answer is otherwise free.
``ln_victim_shape``    The victim is one eligible way, or none, and
                       ``victim_found`` says which. The replacement engine
                       is cut out, and the rule is asserted in every
                       simulation test instead.
Way masks              ``rows`` and ``cover`` only: within ways 0 to 3
                       (below)
=====================  =====================================================

Everything else is free in every cycle: the class, the way masks, the
policy and the learned values, the replay queue's answers (a park, a line
wait, room), the write-back buffer's CAM, free entry and caps, fill beats,
buffer copies and read copies for any MSHR at any time, the fill status and
dirty flag of an install (a failed install writes no tag) and the poison
events. Each of
these only chooses among outcomes that the S3 decision already allows, so
leaving them free adds behaviour and takes none away.

=============================  ==============================================
Property                       Meaning
=============================  ==============================================
``ln_s2_tags_unique``          No two valid ways hold one tag in the row that
                               S2 sees (after forwarding)
``ln_s3_tags_unique``          The same for the row that S3 decides on
``ln_write_tags_unique``       The same for the row that S3 writes
``lf_row0_unique``,            The same for rows 0 and 1 of the RAM, also in
``lf_row1_unique``             reset (formal only)
``ln_mshr_unique``             No two MSHRs in the CAM hold one line. Bypass
                               MSHRs count, since a read merges into them.
``ln_victim_not_reserved``     An allocation or full write never takes a way
                               that an MSHR in the CAM reserves
``ln_s3_way_or_mshr``,         A line valid in a way of the row that S3 sees
``ln_write_way_or_mshr``,      or writes, or in a RAM row, is in no MSHR of
``lf_row*_way_or_mshr``        the CAM (the MSHR whose install writes the row
                               aside)
=============================  ==============================================

An MSHR leaves the CAM when its install passes S3 and stays valid until its
waiting reads are copied. The same line may then miss again into a second
MSHR, so "at most one MSHR" is stated on the CAM, which is what every
lookup searches. The way-or-MSHR rule goes further than the specification:
a line that is valid in a way is in no MSHR of the CAM at all, bypass MSHRs
included, because a lookup that hits never allocates and a line in the CAM
is installed only by its own MSHR.

The proof is bounded. ``cam`` checks the MSHR and victim rules with all 16
ways to depth 14, and ``rows`` checks every rule with the way masks held to
ways 0 to 3 to depth 10. A depth of 10 covers a miss, its fill and a second
lookup of the line right behind its install: after reset in step 0, a miss
issued in step 1 allocates in S3 in step 3, a buffer copy completes it in
step 4, its install is granted in step 5 and passes S3 in step 7, and a
lookup of the same line issued in step 6 meets the install in S2 and S3 in
step 7 and decides in step 8. Assertions are sampled at the clock edge, so
a failure in step 8 shows in step 9, the last of the ten. The cover task
reaches these states, which shows that the properties are not vacuous:

=============================  ==============================================
Cover                          Reached
=============================  ==============================================
``lc_meet``                    Two lookups of one line in S2 and S3
``lc_install_then_hit``        A lookup right behind the install of its line
                               hits the installed way
``lc_merge_behind_alloc``      A miss merges into the MSHR that the lookup
                               ahead of it allocated
``lc_alloc_beside_pending``    An allocation in a set with a reserved way
=============================  ==============================================

We first wrote induction lemmas that tie each stage's view to the rows and
the CAM (S2 row, forwarded row, corrected hits, CAM hit and pending mask,
installs in flight). With them, k-induction at depth 2 ran for 6 minutes
without an answer and abc pdr for 3 minutes without converging, so the
lemmas were dropped and the proof is bounded. With all 16 ways the tag
rules took over a minute a step from step 8 on, which is why ``rows`` holds
the way masks to four ways. The proof leaves out init and state rows, a
reset after the first cycle, the replacement policy itself (the victim is
free under ``ln_victim_shape``), the write-back buffer and the replay queue
(free answers), and everything about data.

Results
~~~~~~~

Measured with ``make formal`` in a CI run (a clean clone, ``bash .ci/run``)
at commit 2c3058f. Each task must end in PASS, and an undecided proof fails
the target unless the task is listed in the known issues. The 22 tasks took 472 s together.

The target now runs ``FORMAL_PARALLEL`` tasks at a time (``JOBS`` by
default) and prints the result lines in list order once all have ended.
With three at a time on a shared machine (load about 12 on eight cores),
the 22 tasks passed in 339 s, where their own times added up to 994 s. The
longest was ``lines.sby rows`` at 200 s, and on eight cores the target
cannot end sooner than its longest task.

=============  =========  ===================================  =======  ======
File           Task       Kind                                 Result   Time
=============  =========  ===================================  =======  ======
fe_order.sby   prove      k-induction, depth 3, unbounded      PASS     3 s
fe_order.sby   cover      both cover statements, depth 16      PASS     3 s
fe_hold.sby    prove      k-induction, depth 6, unbounded      PASS     1 s
fe_hold.sby    cover      cover statements, depth 8            PASS     1 s
wbb.sby        bmc        bounded, depth 9 from reset          PASS     44 s
wbb.sby        cover      pair retired, copy after B, <= 10    PASS     4 s
wbb.sby        prove      abc pdr, unbounded                   PASS     49 s
resp.sby       rd_prove   k-induction, depth 2, unbounded      PASS     84 s
resp.sby       rd_cover   wait of 3 grants, depth 8            PASS     4 s
resp.sby       wr_prove   k-induction, depth 2, unbounded      PASS     6 s
resp.sby       wr_cover   wait of 3 grants, depth 8            PASS     1 s
arb.sby        prove      k-induction, depth 2, unbounded      PASS     3 s
arb.sby        cover      wait of 3 grants, depth 8            PASS     18 s
regs.sby       prove      k-induction, depth 2, unbounded      PASS     1 s
regs.sby       cover      row held back, then taken            PASS     1 s
lines.sby      cam        bounded, depth 14, 16 ways           PASS     43 s
lines.sby      rows       bounded, depth 10, ways 0 to 3       PASS     88 s
lines.sby      cover      four cover statements, <= 9          PASS     22 s
ports.sby      rd_bmc     bounded, depth 10 from reset         PASS     25 s
ports.sby      rd_cover   four cover statements, depth 10      PASS     22 s
ports.sby      wr_bmc     bounded, depth 11 from reset         PASS     30 s
ports.sby      wr_cover   five cover statements, depth 10      PASS     19 s
=============  =========  ===================================  =======  ======

Faults put into copies of the RTL were found by the line placement tasks.
With the
pending-way correction of S3 dropped (``pend_c`` without
``prev_pend_set_reg``), ``cam`` fails ``ln_victim_not_reserved`` at step
5. With the hit correction dropped for a line that the operation ahead
wrote (no ``prev_tag_set_reg`` term), ``rows`` fails
``ln_write_tags_unique`` at step 5. In simulation, random_multi.few_ids
finds each rule of ``atc_lines_prop`` with one of six such faults, and the
pending-way fault is found by ``ln_victim_not_reserved`` alone, since the
older ``a_victim_eligible`` checks against the corrected mask.

We also ran the proofs on mutated copies. With mutant m30 the pointer keeps
the granted entry, and ``rd_prove`` found a counterexample from reset at
depth 6 (on the pointer shape). With mutant m08 the class arbiter turns into
fixed priority, and the induction of ``arb.sby prove`` failed, which fails
the task.

For the write-back buffer, the cover task reaches a
copy granted after its entry's B at step 6 and the retirement of the younger
entry of a same-line pair at step 7. Two faults put into a copy of
``atc_wbb`` were both found by the unbounded proof: the same-line wait taken
out of ``issuable`` (``wp_line_order`` fails at step 5) and a waiting copy
no longer holding its entry (``wp_release`` fails at step 7).

Not proved
~~~~~~~~~~

That every accepted request is answered exactly once and in per-ID order is
proved only to a bounded depth, and only at the narrowed sizes (see the
Verification plan, section Formal). That every accepted request is answered
at all is checked in simulation only, at the end of each test.

The MSHR file (``atc_mshr``) has no size parameter, and at 32 entries with
their 512-bit line buffers a proof of the whole unit does not fit in
minutes. Its uniqueness rule (never two entries of one line in the CAM) is
decided in the tag pipeline and is checked together with it by
``lines.sby``, bounded and with allocations held to four entries. The rest
of the unit (fill order, copies, quotas, the poison table) stays with the
simulation checker ``atc_mshr_chk``.

The data write queue credits are shared by the arbiter, the data unit and the
queue. ``atc_dwq`` alone only sees pushes, so an overflow proof needs the
credit counter of ``atc_fe_arb`` and the D1 to D4 stages of ``atc_data``
together, and no formal top for them is written yet.

Layout, equivalence and gate level
----------------------------------

The open reference flow lays out the 128 KiB, 16-way build (``SET_W`` 7) on
ASAP7 from the same RTL, constraints and layout config as ``make synth``. Each
block is synthesized with ``ATC_RAM_MACROS``, so every array over 4,096 bits
becomes fakeram7 or fakeregfile macros, and the netlist goes through the stock
OpenROAD-flow-scripts from floorplan to GDS. The tools behind each step are
listed in ``tools/README.rst``.

Constraints
~~~~~~~~~~~

``syn/atc_slc.sdc`` has one clock ``clk`` of 2,780 ps. Every input and
output has a maximum delay of a fifth of the period and its own minimum delay
(50 ps on inputs, -50 ps on outputs, a 50 ps hold requirement outside). The
one exception is a false path from ``slice_id``, which is tied at integration
and does not change while the slice is out of reset. A unit laid out alone
gets the same file, and the exception applies only where the unit has the
port.

Layout config
~~~~~~~~~~~~~

``syn/config.mk`` holds the settings, in the flow's own variables:

================================  ==========================================
Setting                           Value
================================  ==========================================
Platform and cells                asap7, RVT
Corners                           ``CORNER = WC``, ``CORNERS = WC BC``, each
                                  with its NLDM cells and the macros' Liberty
Macros                            six fakeram7 and fakeregfile types in
                                  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``,
                                  ``GDS_ALLOW_EMPTY = fake.*``
Macro halo                        10 um (``MACRO_PLACE_HALO = 10 10``)
Floorplan                         40 % core utilization, square, 2 um margin
Placement density                 0.55
Repair margins                    setup 0 ps, hold 10 ps
Sign-off figures                  ``syn/report.tcl`` after the final report
================================  ==========================================

The macros have a typical Liberty view only, so their pins are timed at
typical values at both corners.

The halo is wider than the 2 um we started with. The macro placer keeps the
halo on the pin edge of a macro only, and at 2 um it put the pin edge of each
128x64 register file 2.1 um from the back of the next. The router then left
1,667 violations on M4 in ``atc_learn``. At 10 um that unit still fails (see
below), but with 777.

Whole slice or unit by unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 128 KiB slice has 389,358 cells and 93,566 registers after synthesis,
with 80 macros. We first laid it out whole (``make pnr PNR_TOPS=atc_slc``,
2 um halo). Floorplan, placement, clock tree and global route took 28 minutes
on three threads, with a setup slack of +407 ps at the slow corner after
global routing. The detailed router then gave up after three rounds with
2,746 violations, 2,214 of them within 3 um of a fakeregfile_128x64 macro, and
some nets unrouted.

``make pnr`` therefore lays the slice out unit by unit, as the requirements
allow for blocks past 40,000 cells. ``PNR_TOPS`` lists the eleven units
instantiated in ``atc_slc`` (``atc_frontend``, ``atc_tagpipe``,
``atc_replay``, ``atc_learn``, ``atc_mshr``, ``atc_data``, ``atc_wbb``,
``atc_memif``, ``atc_resp``, ``atc_regs``, ``atc_maint``), each built as top with the
slice's ``SET_W`` and laid out from the same config and SDC. Note that the
port delays of the SDC then apply at each unit's ports, so a path that crosses
units is timed in two halves, each with a fifth of the period outside it. The
wiring between units in ``atc_slc`` is not laid out.

Pass criteria
~~~~~~~~~~~~~

``syn/report.tcl`` runs inside the router after the flow's final report, on
the parasitics that the flow extracted. It writes
``reports/asap7/<top>/base/6_signoff.rpt`` with the cells, area, the nets and
the routed nets, and for each corner the worst setup and hold slack, the
number of failing endpoints and the worst 50 of them with their start points.
``syn/pnr_report.py`` reads that file and the router's own violation count
(``5_2_route.json``, checked against the markers of ``5_route_drc.rpt``). A
block passes when every signal net with two or more pins has wires, the
router reports no violation, and neither setup nor hold slack is negative at
either corner. A missing file or section, or a line that the script cannot
read, fails the block, and so does a flow that stops before its final report.
A unit whose flow stops early ends ``make pnr`` there, and ``make -k pnr``
goes on with the other units. Each unit that reached its report has its
figures in ``build/pnr/<top>/signoff.txt``.

Equivalence
~~~~~~~~~~~

``make equiv`` proves the routed netlist of each block (``6_final.v``) equal
to its RTL. The reference is written from the RTL with the block's
``SET_W`` and ``ATC_RAM_MACROS``, the macros are compared at their pins, and
the synthesis stages of the block guide the search. Registers are free (not
paired one to one), and registers that no reset sets may power up in any
state. Only a proof passes. A block whose layout did not reach its sign-off
report is not checked.

Gate level
~~~~~~~~~~

``make gls`` runs the ``smoke`` test (seed 1) on the synthesized 128 KiB
slice in the event simulator, with the RVT cell models of the platform and
the macro models of ``syn/models``. No register is given a start value, so the
netlist starts at x. ``dv/gls/wrap.py`` writes a stand-in for ``atc_slc`` that
has its ports and holds two copies: the netlist, which drives the ports, and
the RTL, which runs in lockstep on the same inputs. The RTL copy feeds the
lookup trace that ``tb_slc`` reads at ``dut.s3_*``, because the netlist has no
such nets. Each cycle after reset the stand-in checks that every control
output (each valid, ready and last, ``irq``, ``s_apb_pslverr`` and the two
room counts) is 0 or 1, and that every output bit that the RTL copy knows has
the same value on the netlist. The test's own checks then run on the ports of
the netlist.

We checked that the check can fail: with the driver of ``s_axi_bvalid`` cut
in a copy of the netlist the test failed with 23 unknown values and 23
lockstep mismatches.

Results
~~~~~~~

Measured with ``make pnr LAYOUT_THREADS=3`` at commit c5dd64a (the slice
unit by unit, 10 um halo, deep arrays tiled from 64-row register files), on
a shared machine. The slice's RTL, constraints and layout settings are the
same at the commit this document describes, where ``make pnr`` found the
layouts and proofs up to date and ran the gate-level test again. Slack is in ps, areas in um2. Cells are the
standard cells after layout, without fill and tap cells.

============  =======  ========  ======  =======  =======  =====  ======  ====  ======  ====  ======
Unit          Cells    Cell      Macros  Die      Nets     DRC    WC      WC    BC      BC    Result
                       area              area     routed          setup   hold  setup   hold
============  =======  ========  ======  =======  =======  =====  ======  ====  ======  ====  ======
atc_frontend   71,130   8,682.6      13   21,101   73,722      0   123.1  45.6  1068.3  21.9  pass
atc_tagpipe    19,881   2,518.3      20   17,915   21,759      0   329.1  61.2  1032.1  19.5  pass
atc_replay      5,407     687.8       0    1,945    5,588      0  1192.9  31.0  1436.5  28.3  pass
atc_learn     160,297  22,622.1      48   83,559  163,316      0   254.4  57.4  1310.8  13.3  pass
atc_mshr      161,589  20,360.8       0   44,359  163,696      0   491.4  81.6  1164.8  37.5  pass
atc_data       70,535   8,822.8      24  187,417   76,345      0   442.4  50.6  1083.5  22.4  pass
atc_wbb        21,602   2,579.8      13    8,539   22,942      0   794.2  53.2  1262.5  25.2  pass
atc_memif       7,257     897.1       0    1,957    7,920      0  1427.4  24.5  1551.6  21.4  pass
atc_resp       29,522   3,486.1       8   12,070   31,346      0   648.8  46.5  1244.3  26.6  pass
atc_regs       16,949   2,245.4       0    5,608   17,352      0   984.1  57.0  1527.9  35.8  pass
atc_maint       1,445     185.0       0      574    1,676      0   215.1  12.9  1229.4  25.6  pass
============  =======  ========  ======  =======  =======  =====  ======  ====  ======  ====  ======

Every net of the eleven units is routed, the router reports no violation,
and no endpoint fails at either corner, so no failing path is listed. The
worst setup slack of ``atc_frontend`` at WC fell from 173.0 to 123.1 ps when
the quota terms moved into their own module. We have not traced that path,
and it leaves the unit as the one with the least setup slack at WC.

An earlier run tiled the tag, state and sampler arrays from the platform's
128-row register file (fakeregfile_128x64). ``atc_tagpipe`` and
``atc_learn`` then ended with 1,396 and 777 router violations, nearly all on
M4 within 0.5 um of that macro's pin edge, most of them shorts or spacing
faults between a signal wire and a VDD or VSS strap. The macro's abstract
puts the M4 supply straps 24 nm from its signal pins (half the gap of the
64-row and 32-row register files, which route cleanly), and a wider halo did
not help. The RAM wrapper therefore tiles every array deeper than 32 words
from fakeregfile_64x64. At full size this doubles the macro count of the tag
and state arrays.

Equivalence passed for all eleven routed units (``make equiv``, exit 0
each, none of them with an allowance for x). At an earlier commit (1011325)
the references of ``atc_frontend`` and ``atc_mshr``
held array reads whose index could pass the end of the array, which read as
x, so those two were proved with that x free to take any value. The reads
were these:

* the three comparison terms of the tracker quotas, picked by a 2-bit
  offset,
* the pool margin of the MSHR quota, picked by ``2 - widen``, and the copy's
  reserve term, picked by ``cls * 4 + (same_class ? 0 : 1)``,
* the head of each return queue in the arbiter, read by a 6-bit slot whose
  top bits are the class.

None of them could reach past the end in operation. The tracker quotas have
three terms behind a 2-bit offset. In the other two cases the reference cuts
the array to the entries that it proves the index can reach, while the index
keeps its full width, so the spare index values read x. The reads now pick
their entry by a case or by constant indices, with the same result for every
index in range. The equivalence checker then finds no x in either reference,
and both routed units were proved again without the allowance for x
(``tools/logs/equiv.txt``).

The gate-level run passed (``make gls``):
``smoke`` passed on the synthesized 128 KiB slice, the control outputs were unknown for the first 2
cycles of reset and known on every one of the 1,193 cycles after it, and the
netlist's outputs matched the RTL copy wherever the RTL knew them.

=======================================  ==============================
Run                                      Time
=======================================  ==============================
``make pnr`` from a clean build          50 minutes (eleven units, three
                                         threads, with other builds on
                                         the machine)
Equivalence of the routed units          6 minutes in all (eleven)
Whole slice up to global route           28 minutes (an earlier run)
Whole slice, detailed route              6 minutes, then it stopped
                                         (an earlier run)
=======================================  ==============================
