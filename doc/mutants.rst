Mutation testing
================

We check the tests by planting one-line faults in the RTL and running the
test named for each fault. Every mutant is a deliberate bug, applied to a
copy of the repository in the build folder. The RTL in ``rtl/`` is never
changed by these runs, and no mutant is ever committed as RTL.

The table ``dv/mutants/mutants.tsv`` holds every mutant: the file and line,
the old and new text, the test that should catch it and the result of the
last recorded run. The test is a top-level test of ``dv/tests/list.txt`` or
a proof task, written ``formal.FILE.TASK`` for task ``TASK`` of
``dv/formal/FILE.sby``. The table was committed before the first run. A row
leaves it only when its mutant does not build or its line no longer exists,
and a later draw only adds rows.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the unit files of one block, ``rtl/atc_slc.f``
for the slice or ``rtl/atc_hn.f`` for the home node (``--block hn``), leaving
out the RAM wrappers and the two top levels. A file belongs to the home node
when its name starts with ``atc_hn``. The SECDED coders, which the home node
shares with the slice, are drawn only with the slice. The drawer skips declarations, ``for``
headers and the reset branches (every test starts with a reset, so a fault
there says nothing about the tests). A line is a candidate when at least one
operator of the list below applies to it.

Each candidate is sorted into one of two pools. A line is control logic
when it is an ``if`` or ``case`` condition, a counter update, or assigns a
single bit or a valid, ready, state, pointer or count signal. Every other
line is datapath. ``shuf`` orders each pool, with a random source fixed by
the seed (20261220), and the first 15 lines of each pool are taken. The
operator and the place on the line are then picked from the faults that
apply, by a hash of the seed and the line, so a draw can be repeated
exactly.

=============  =================================================
Operator       Fault
=============  =================================================
eq-ne          ``==`` and ``!=`` swapped
logic-and-or   ``&&`` and ``||`` swapped
bit-and-or     binary ``&`` and ``|`` swapped
inc-dec        ``+ 1`` and ``- 1`` swapped
bit-index      a constant bit index moved by one
const-flip     ``1'b0`` and ``1'b1`` swapped
drop-or-term   one term of an OR dropped
lt-le          ``<`` and ``<=``, or ``>`` and ``>=``, swapped
drop-not       a ``!`` or ``~`` dropped
=============  =================================================

The test of each row comes from the unit of its file.

=================================================  ===========================
Unit files                                         Test
=================================================  ===========================
``atc_secded_enc.v``, ``atc_secded_dec.v``         errors
``atc_fe_order.v``, ``atc_resp.v``                 random_multi.few_ids
``atc_fe_classq.v``, ``atc_fe_arb.v``,             random_multi
``atc_frontend.v``, ``atc_mshr.v``,
``atc_mshr_entry.v``, ``atc_dwq.v``,
``atc_data.v``, ``atc_memif.v``
``atc_repl.v``, ``atc_tagpipe.v``,                 lru_exact
``atc_tag_decide.v``
``atc_wbb.v``                                      random_multi.hot_lines
``atc_regs.v``                                     regs
``atc_fe_hold.v``                                  random_multi.room_ignored
``atc_fe_quota.v``                                 room_tracker_quota
``atc_regs_quota.v``                               regs_limits
``atc_regs_counters.v``                            counters_random
``atc_replay.v``                                   replay_release_park
``atc_learn_sampler.v``, ``atc_learn_hist.v``,     policy_exact.pdp
``atc_learn.v``
``atc_maint.v``                                    maint_range
=================================================  ===========================

The home node rows run against the home node's own tests.

=================================================  ===========================
Unit files                                         Test
=================================================  ===========================
``atc_hn_intake.v``, ``atc_hn_regs.v``             hn_errors_request
``atc_hn_decide.v``, ``atc_hn_pipe.v``             hn_decision_table
``atc_hn_tracker.v``, ``atc_hn_bib.v``,            hn_random.few_lines
``atc_hn_snoop.v``, ``atc_hn_memif.v``,
``atc_hn_cmp.v``, ``atc_hn_dbuf.v``
=================================================  ===========================

A survivor's row may later name a better test, or a proof task, once a check
that the fault violates has been written.

More rows are drawn with ``draw.py --add --seed N`` and a seed not used
before. The new rows get the next free IDs, and an ID is never reused.
``--files`` limits a draw to some unit files, which is how a new unit gets
its own rows.

Running the mutants
-------------------

``dv/mutants/run.py`` exports a commit (``HEAD`` unless ``--source`` says
otherwise) into the build folder and runs every test named in the table on
that unmutated baseline. Only the mutants whose test passes there are run.
A unit joins when its own test passes, so a row whose test fails unmutated
is skipped, and the run names the row and the test. A test that gives no
result at all on the baseline (it does not compile, the simulator crashes
or the proof does not run) fails the run, because nothing can be judged.

Each mutant then gets its own copy. The old text is found on its line, or
by its text at the nearest place if the line has moved, and replaced by the
new text. The test runs in the event simulator through the Makefile's
``test-event`` target, with the plusargs of ``dv/tests/list.txt`` and no
known-issues list, so any failure counts. A home node row runs through
``test-hn-event`` instead, with the plusargs of ``dv/hn/tests/list.txt``,
where a test without an ``@N`` marker runs at ``SET_W=2``. Until the home
node's test list exists, its rows are skipped like those of a failing
test. A test log longer than 32 MiB is cut to its first and last
16 MiB, because a mutant that fails a check in every cycle can write
gigabytes before its time-out. A proof task runs with ``sby`` in
the mutated copy instead, and its baseline is the same task on the
unmutated copy. ``--sim verilator`` builds each copy with the Makefile's
Verilator rule instead, starting from the baseline's object files. That is far
slower, because every copy is verilated again. On a loaded machine the
first Verilator copies took 7 to 9 minutes each, where an event-simulator
run with its compile takes 10 to 40 seconds.

=============  ==========================================================
Result         Meaning
=============  ==========================================================
killed         The test failed (a scoreboard or model error, a bound
               assertion, the testbench's cycle watchdog or a simulator
               stop), or the proof did not pass.
survived       The test passed.
timeout        No result within ten times the baseline run time (at least
               120 s, or 300 s for a proof). This is not a kill.
not built      The copy did not compile, or the proof did not run. The row
               leaves the runs.
gone           The old text is no longer in the file. The row leaves the
               runs.
equivalent     The mutant was shown to change no behavior at the ports.
waived         Accepted with a written reason. At most two rows may be
               waived.
=============  ==========================================================

A row that leaves the runs stays in the table with its state and a note, as
the record of why it is no longer run. Rows whose line is gone get
replacement rows drawn from the same unit file.

``make mutants`` runs every mutant whose test passes, ``JOBS`` at a time.
It fails when a mutant survives or times out and is neither equivalent nor
waived, when a row has to leave the runs, and when a test gives no result
on the baseline. After the baseline it prints the expected cost of the
mutant runs, taking each mutant as long as its test ran unmutated, and it
prints its run time on the last line. A single mutant
is run with ``run.py --build DIR m07``. ``--record`` writes the results into
the table (``make mutants MUTANT_ARGS=--record``), and ``--test NAME`` tries
the chosen mutants against another test without recording anything.

Equivalence proofs
------------------

``dv/mutants/equiv.py`` proves a mutant equivalent to the original unit. It
exports the commit twice, applies the mutant to one copy and runs Yosys's
``equiv_make`` and ``equiv_simple`` on the flattened unit. Signals of the
same name in both copies are matched, apart from those the mutant changes
on purpose, which are listed with the unit in the script. Every matched
signal (the outputs among them) must then be proved equal, each from the
matched signals a few cycles back. Both copies are assumed to start in the
same state.

For example, m04 gives ``s2_inst_bypass_next`` a default of 1. The two
install-bypass flags of S2 and S3 then differ from the original whenever no
install is in the stage, so they are left unmatched, and the proof shows
that no output and no other register of ``atc_tagpipe`` ever sees the
difference.

The equivalence checker was also run on m04, with the mutated tag pipeline
synthesized and checked against the original RTL. It gave no answer without
a reset, after the reset or with both designs started by the reset (12 to 25
minutes each), because it found no relation between the registers that
covers the install-bypass flags, so the Yosys proof stands in for it (the
verdicts are in ``tools/logs/m04_equiv.txt``, beside the unmutated copy's
pass in under a minute).

Results
-------

The first 30 lines were drawn from the RTL of commit 622a407. On the
integrated RTL five of their old texts are gone (m03, m05, m14, m16 and
m20), so m31 to m35 were drawn from the same unit files to replace them.
Rows m36 to m55 give every unit added since the first draw its own lines:
the holding buffer, the tracker quotas, the quota and counter registers,
the replay queue, the tag decision, the three learning unit files and the
maintenance engine. Each got one control and one datapath line, except the
counter registers (one control line, having no datapath line) and the
replay queue (one control and two datapath lines). When the limit rule of
the replay queue changed, the line of m44 left the RTL, and m56 was drawn
from the same file to replace it. The 50 rows in the runs are 25 control and
25 datapath lines. The table keeps the drawn line
numbers, and the note of each row gives the line it was found on.

The recorded run is ``make mutants JOBS=4 MUTANT_ARGS=--record`` at commit
6155c34, in the event simulator on a shared machine. It took 250 s.

=============  ======================================================
Result         Rows
=============  ======================================================
killed         48
equivalent     m04
waived         m33
gone           m03, m05, m14, m16, m20, m44
=============  ======================================================

m56 was run alone at commit 648dec7 and is killed by the cycle watchdog.
In the CI run at commit 2c3058f (``make mutants``, 196 s) 48 rows were
killed and the two survivors were m04 and m33, as the table accepts.
m51 survived the recorded run and was killed afterwards by a new test (see
below), run alone at commit 897aa0f. The seeds of
``ecc_clean`` and ``random_multi.all_classes`` changed in a later merge, so
m02 and m08 were run again at commit e0c6b9e, and both are still killed.

Checks written for the survivors
--------------------------------

Five mutants survived the first recorded run, and five more survived their
first test on the integrated RTL. Each check below was written from the
specification or the unit's stated behavior, and then tried on the mutant.

m02 (``atc_data.v``)
   Every read counted as a corrected ECC error. The test ``ecc_clean`` runs
   random traffic over all 16 classes with no error injected and expects
   ``ECC_CORR``, ``ECC_UNCORR`` and their interrupt bits to stay clear, and
   ``ecc_count`` expects exactly one count per read of a line with one
   injected single-bit error, with clean reads and partial writes between
   them. ``ecc_clean`` kills m02.

m08 (``atc_fe_arb.v``)
   The class arbiter turned into fixed priority. The class turns are
   round-robin, so while a class offers, no other class may be granted
   twice (``atc_rr_fair_prop``, bound for every class). The assertion kills
   m08 in ``random_multi.all_classes``, and the proof ``arb.sby prove``
   fails on the mutated copy.

m11 (``atc_regs.v``)
   The sweep row counter also advanced on a request that was not taken. In
   the slice the sweep is taken in every cycle, because the port is closed
   while it runs, so no top-level test can see it. The sweep must offer a
   row until it is taken (``atc_hold_prop``), and ``regs.sby prove`` fails
   on the copy.

m30 (``atc_resp.v``)
   The R pointer kept the granted entry in the upper group. The order of
   responses of different IDs is free, and in the slice an entry becomes
   ready again only many cycles after its grant, so no top-level test sees
   a longer wait. With every input free the entry can be ready again at
   once and be granted twice while another waits, and ``resp.sby
   rd_prove`` fails on the copy.

m46 (``atc_tag_decide.v``) and m52 (``atc_learn.v``)
   These survived the test of their unit's table entry and are killed by the
   test aimed at their code: ``replay_class_held`` for the limit reasons of
   a park, and ``policy_exact.drrip`` for the set-dueling counter.

m04 (``atc_tagpipe.v``)
   Proved equivalent with ``equiv.py`` (see above) at commit 152b4d4, in
   359 s.

Waived
~~~~~~

m33 (``atc_tagpipe.v``)
   The park reason is driven for every lookup in S3 instead of only for a
   returned read or write. Its only reader, ``atc_replay``, uses it only
   for a parked or returned read or write, where both texts give the same
   reason. A proof would need the tag pipeline and the replay queue
   together, and was not written.

m51 (``atc_learn_hist.v``)
   The recording total of a histogram restarts at all ones instead of zero
   after each epoch, so each later epoch counts one reuse too few. All PDP
   tests passed with it. ``pdp_cover_edge`` now builds, in every epoch, a
   histogram whose first bin holds 127 of 255 reuses at COVER 8, one reuse
   short of half, and compares the learned distance with the model after
   the third epoch. The mutant makes it 1 instead of 2.

Home node
---------

The home node has its own 20 rows, m57 to m76, drawn as a later draw that
only adds rows (``draw.py --block hn --add --seed 20261236 --control 10
--datapath 10``) from the unit files of ``rtl/atc_hn.f`` at commit 952a5a7.
They are 10 control and 10 datapath lines. The draw gave six lines to the
tracker, four to the memory manager, three to the request intake, two each
to the filter pipeline and the registers and one each to the decision
table, the BIB and the snoop unit. The completion unit and the data buffer
drew none. As with the slice, every row is a deliberate bug that is applied
only to a copy in the build folder.

The table was committed before the first run. The recorded run is
``run.py --jobs 3 --record m57 ... m76`` at commit 2974526, in the event
simulator on a shared machine, after the three tests had passed unmutated
(``hn_decision_table`` in 10.7 s, ``hn_errors_request`` in 3.4 s and
``hn_random.few_lines`` in 12.2 s). The runner expected 65 s of mutant runs
at three jobs. The run took 202 s, most of it spent waiting on the two
time-outs.

=============  ======================================================
Result         Rows
=============  ======================================================
killed         m57, m58, m60 to m63, m65 to m69, m71, m73 to m76
survived       m70, m72 (killed after the changes below)
timeout        m59, m64 (killed after the changes below)
=============  ======================================================

Eight rows are killed by the cycle watchdog, seven by a bound assertion of
the unit's own checker and m60 by a testbench error. m67 survived
``hn_errors_request``, in which the holding buffer never seems to hold two
requests. Its row now names ``hn_random.few_lines``, where the watchdog ends
the run (run alone at commit ba12703).

The first run left four rows alive, and each was then met by a change to
the testbench, never to the design:

* m59 and m64 (``atc_hn_memif.v``) reuse a slice write ID while its write
  is open. The testbench reported it at once, but an error did not stop the
  run in the event simulator, which timed out after 122 s (no kill). The
  testbench now stops after 20 errors, and both rows are killed by the
  memory manager's checker.
* m70 (``atc_hn_pipe.v``) makes a lookup right behind a write of the same
  row see every way as uncorrectable, and logs a false filter error. Every
  home node test now ends by checking that ``ERR_COUNT``, ``ERR_INFO``,
  ``IRQ_STATUS`` and ``ECC_CORR`` are clear, and the row now names
  ``hn_set_b2b``, whose back-to-back lookups of one set kill it.
  ``hn_decision_table`` looks up one request at a time and never reaches
  the line.
* m72 (``atc_hn_regs.v``) sets ``ECC_CORR`` to all ones on a write instead
  of clearing it. ``hn_errors_request`` now writes both counters and reads
  them back, and the registers' checker kills the row.

The four rows were run again with ``run.py --record`` and are recorded as
killed at the commits the table gives. All 20 home node rows are killed.

Units that landed after that draw (the class quotas in the intake and the
BIB, the reservation and the issue arbiter, the counters and the filter
error injection) got their share by a second later draw of ten rows, m77 to
m86 (``draw.py --block hn --add --seed 20261237 --control 5 --datapath 5``
over ``atc_hn_resv.v``, ``atc_hn_issue.v``, ``atc_hn_regs_counters.v``,
``atc_hn_intake.v``, ``atc_hn_bib.v`` and ``atc_hn_pipe.v``), committed
before any run. Seven lines fell in the filter pipeline, one each in the BIB
and the issue arbiter, and none in the other files. The same changes took
the lines of m62 and m67 (intake) and m70 (filter pipeline) out of the RTL,
so those rows are recorded as gone. Later, the memory manager's rule that
an access is presented only with its room bit high in that cycle rewrote
the line of m61, which is recorded as gone too. The other nine rows on the
memory manager and the tracker were run again at commit 2f95b1e
(``run.py --record``) and are killed.

The first run, at commit 7116daa against the unit tests of the table of
unit files, killed m77, m79, m80 and m82 and left six alive. Each survivor
was then met without touching the design:

* m83 and m85 (filter pipeline) are killed by the pipeline checker in
  ``hn_set_b2b`` and ``hn_random.few_lines``, which reach back-to-back
  lookups, and m86 in ``hn_perf_alloc``, where consecutive lookups of
  different sets forward the NRU row.
* m81 only matters when the lookup two behind an injecting write takes its
  row from the forwarding registers. ``hn_filter_inject.b2b_single`` and
  ``.b2b_double`` were written for it: a lookup that writes no row sits
  between the injecting write and the next lookup of the set. The pipeline
  checker kills m81 there.
* m84 gives the arbiter's lowest-class index a default of 15 instead of 0.
  The default is read only when no class asks, and then no entry is
  picked. ``equiv.py`` proves every other signal of ``atc_hn_issue`` equal
  with Yosys's equivalence passes; the team's equivalence checker was not
  run on it.
* m78 moves the BIB's write pointer onto the entry just served instead of
  past it. In the home node the memory manager takes every BIB write offer
  in the cycle it is made, and at most one BIB entry starts to write a
  cycle, so the pointer never decides between two waiting entries. The BIB
  checker now asserts the round-robin order of the offers, but no test can
  reach a second waiting entry. The row is waived, the second waiver of the
  project beside m33. No proof was run.


Table
-----

.. list-table::
   :header-rows: 1
   :widths: 5 8 16 30 30 14 9

   * - ID
     - Kind
     - Line
     - Old text
     - New text
     - Test
     - Result
   * - m01
     - control
     - ``atc_mshr.v:230``
     - ``assign retire_copy = copy_done_valid & entry_free[copy_done_idx] &``
     - ``assign retire_copy = copy_done_valid | entry_free[copy_done_idx] &``
     - random_multi
     - killed
   * - m02
     - control
     - ``atc_data.v:601``
     - ``assign ecc_corr_evt   = d4_flags_reg[F_READ] && |d4_corr_reg;``
     - ``assign ecc_corr_evt   = d4_flags_reg[F_READ] || |d4_corr_reg;``
     - ecc_clean
     - killed
   * - m03
     - control
     - ``atc_wbb.v:194``
     - ``issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] & valid_reg);``
     - ``issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] | valid_reg);``
     - random_multi
     - gone
   * - m04
     - control
     - ``atc_tagpipe.v:278``
     - ``s2_inst_bypass_next = 1'b0;``
     - ``s2_inst_bypass_next = 1'b1;``
     - lru_exact
     - equivalent
   * - m05
     - control
     - ``atc_tagpipe.v:526``
     - ``s3_evict_dirty = (do_alloc | do_full) & victim_dirty;``
     - ``s3_evict_dirty = (do_alloc) & victim_dirty;``
     - lru_exact
     - gone
   * - m06
     - control
     - ``atc_mshr.v:102``
     - ``assign s3_alloc = s3_valid & ((s3_kind == KIND_ALLOC) | ((s3_kind == KIND_BYPASS) & (s3_op == OP_READ)));``
     - ``assign s3_alloc = s3_valid & ((s3_kind != KIND_ALLOC) | ((s3_kind == KIND_BYPASS) & (s3_op == OP_READ)));``
     - random_multi
     - killed
   * - m07
     - control
     - ``atc_repl.v:219``
     - ``older_c[pair_index(i, j)] = 1'b1;``
     - ``older_c[pair_index(i, j)] = 1'b0;``
     - corner_hit_fill
     - killed
   * - m08
     - control
     - ``atc_fe_arb.v:367``
     - ``seen_grant = 1'b0;``
     - ``seen_grant = 1'b1;``
     - random_multi.all_classes
     - killed
   * - m09
     - control
     - ``atc_resp.v:412``
     - ``rd_ready_next[sched_idx] = 1'b0;``
     - ``rd_ready_next[sched_idx] = 1'b1;``
     - random_multi.few_ids
     - killed
   * - m10
     - control
     - ``atc_tagpipe.v:276``
     - ``s2_full_next = 1'b0;``
     - ``s2_full_next = 1'b1;``
     - lru_exact
     - killed
   * - m11
     - control
     - ``atc_regs.v:490``
     - ``if (maint_req_valid && maint_req_ready) begin``
     - ``if (maint_req_valid || maint_req_ready) begin``
     - formal.regs.prove
     - killed
   * - m12
     - control
     - ``atc_memif.v:303``
     - ``if (w_skid_count_reg != {SKID_CNT_W{1'b0}}) begin``
     - ``if (w_skid_count_reg == {SKID_CNT_W{1'b0}}) begin``
     - random_multi
     - killed
   * - m13
     - control
     - ``atc_tagpipe.v:565``
     - ``prev_pend_clr_next = {WAYS{1'b0}};``
     - ``prev_pend_clr_next = {WAYS{1'b1}};``
     - corner_pending
     - killed
   * - m14
     - control
     - ``atc_frontend.v:248``
     - ``.alloc_bypass   (aw_err != RESP_OKAY),``
     - ``.alloc_bypass   (aw_err == RESP_OKAY),``
     - random_multi.single_id
     - gone
   * - m15
     - control
     - ``atc_memif.v:287``
     - ``queue_rd_ptr_next = queue_pop ? queue_rd_ptr_reg + 1'b1 : queue_rd_ptr_reg;``
     - ``queue_rd_ptr_next = queue_pop ? queue_rd_ptr_reg + 1'b0 : queue_rd_ptr_reg;``
     - random_multi
     - killed
   * - m16
     - datapath
     - ``atc_regs.v:327``
     - ``reserve_sum = {SUM_W{1'b0}};``
     - ``reserve_sum = {SUM_W{1'b1}};``
     - regs
     - gone
   * - m17
     - datapath
     - ``atc_repl.v:262``
     - ``elig2 = s3_elig & rrpv2_c;``
     - ``elig2 = s3_elig | rrpv2_c;``
     - policy_exact.srrip
     - killed
   * - m18
     - datapath
     - ``atc_repl.v:386``
     - ``prev_touch_next = (s3_valid_reg & ~s3_init & (s3_touch | s3_insert)) ? promote_way : {WAYS{1'b0}};``
     - ``prev_touch_next = (s3_valid_reg & s3_init & (s3_touch | s3_insert)) ? promote_way : {WAYS{1'b0}};``
     - corner_hit_fill
     - killed
   * - m19
     - datapath
     - ``atc_data.v:576``
     - ``d4_code[i*CODE_W+1] = !d4_enc_code[i*CODE_W+1];``
     - ``d4_code[i*CODE_W+1] = d4_enc_code[i*CODE_W+1];``
     - errors
     - killed
   * - m20
     - datapath
     - ``atc_tagpipe.v:527``
     - ``s3_evict_laddr = s3_evict ? {victim_tag, s3_set} : {LADDR_W{1'b0}};``
     - ``s3_evict_laddr = s3_evict ? {victim_tag, s3_set} : {LADDR_W{1'b1}};``
     - lru_exact
     - gone
   * - m21
     - datapath
     - ``atc_mshr_entry.v:140``
     - ``assign merge_bytes = write_en ? write_strb : {LINE_BYTES{1'b0}};``
     - ``assign merge_bytes = write_en ? write_strb : {LINE_BYTES{1'b1}};``
     - random_multi
     - killed
   * - m22
     - datapath
     - ``atc_repl.v:318``
     - ``promoted_row[j*STATE_W+:STATE_W] = {STATE_W{1'b0}};``
     - ``promoted_row[j*STATE_W+:STATE_W] = {STATE_W{1'b1}};``
     - lru_exact
     - killed
   * - m23
     - datapath
     - ``atc_tagpipe.v:378``
     - ``elig_ways = s3_mask_reg & ~pend_c;``
     - ``elig_ways = s3_mask_reg | ~pend_c;``
     - lru_exact
     - killed
   * - m24
     - datapath
     - ``atc_mshr.v:192``
     - ``(entry_laddr[i*LADDR_W+:SET_W] == s2_lk_laddr[SET_W-1:0])) begin``
     - ``(entry_laddr[i*LADDR_W+:SET_W] != s2_lk_laddr[SET_W-1:0])) begin``
     - random_multi
     - killed
   * - m25
     - datapath
     - ``atc_regs.v:385``
     - ``irq_status_next = irq_status_reg | irq_events;``
     - ``irq_status_next = irq_status_reg;``
     - errors
     - killed
   * - m26
     - datapath
     - ``atc_tagpipe.v:399``
     - ``.s3_insert_distant(insert_brrip & ~lrn_brrip_hit[s3_cls_reg]),``
     - ``.s3_insert_distant(insert_brrip | ~lrn_brrip_hit[s3_cls_reg]),``
     - policy_exact.srrip
     - killed
   * - m27
     - datapath
     - ``atc_fe_arb.v:246``
     - ``pick_low   = {CLASSES{1'b0}};``
     - ``pick_low   = {CLASSES{1'b1}};``
     - random_multi
     - killed
   * - m28
     - datapath
     - ``atc_fe_order.v:109``
     - ``pass_link = pass_match & ~sent_onehot;``
     - ``pass_link = pass_match | ~sent_onehot;``
     - random_multi.few_ids
     - killed
   * - m29
     - datapath
     - ``atc_tagpipe.v:275``
     - ``s2_idx_next = {IDX_W{1'b0}};``
     - ``s2_idx_next = {IDX_W{1'b1}};``
     - lru_exact
     - killed
   * - m30
     - datapath
     - ``atc_resp.v:111``
     - ``above_of[i] = i > index;``
     - ``above_of[i] = i >= index;``
     - formal.resp.rd_prove
     - killed
   * - m31
     - control
     - ``atc_wbb.v:275``
     - ``issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] & unacked);``
     - ``issuable[i] = valid_reg[i] && loaded_reg[i] || !issued_reg[i] && ~|(wait_reg[i] & unacked);``
     - random_multi.hot_lines
     - killed
   * - m32
     - control
     - ``atc_tagpipe.v:689``
     - ``entry[DIRTY_BIT] = 1'b1;``
     - ``entry[DIRTY_BIT] = 1'b0;``
     - lru_exact
     - killed
   * - m33
     - datapath
     - ``atc_tagpipe.v:622``
     - ``assign s3_park_reason = (s3_valid_reg && (kind == KIND_RETURN) && (s3_op_reg != OP_MAINT)) ?``
     - ``assign s3_park_reason = (s3_valid_reg || (kind == KIND_RETURN) && (s3_op_reg != OP_MAINT)) ?``
     - lru_exact
     - waived
   * - m34
     - control
     - ``atc_frontend.v:564``
     - ``.rd_push_valid   (rd_enter_valid && (rd_enter_err == RESP_OKAY)),``
     - ``.rd_push_valid   (rd_enter_valid || (rd_enter_err == RESP_OKAY)),``
     - random_multi
     - killed
   * - m35
     - datapath
     - ``atc_regs.v:511``
     - ``ADDR_PDP_CFG: pdp_cfg_next = s_apb_pwdata & PDP_CFG_MASK;``
     - ``ADDR_PDP_CFG: pdp_cfg_next = s_apb_pwdata | PDP_CFG_MASK;``
     - regs
     - killed
   * - m36
     - control
     - ``atc_fe_hold.v:74``
     - ``in_same_id = (valid_reg[0] && (id_reg[0] == in_id)) || (valid_reg[1] && (id_reg[1] == in_id));``
     - ``in_same_id = (valid_reg[0] && (id_reg[0] == in_id)) && (valid_reg[1] && (id_reg[1] == in_id));``
     - random_multi.room_ignored
     - killed
   * - m37
     - datapath
     - ``atc_fe_hold.v:132``
     - ``room_next = valid_next[0] ? {CLASSES{1'b0}} : may_take_next;``
     - ``room_next = valid_next[1] ? {CLASSES{1'b0}} : may_take_next;``
     - random_multi.room_ignored
     - killed
   * - m38
     - control
     - ``atc_fe_quota.v:132``
     - ``alloc_below = alloc_below || (alloc_dec[c] && under_reserve[c*OFFSETS+1]);``
     - ``alloc_below = alloc_below || (alloc_dec[c] || under_reserve[c*OFFSETS+1]);``
     - room_tracker_quota
     - killed
   * - m39
     - datapath
     - ``atc_fe_quota.v:159``
     - ``{{(CNT_W - 1) {1'b0}}, release_dec[c]};``
     - ``{{(CNT_W - 1) {1'b1}}, release_dec[c]};``
     - room_tracker_quota
     - killed
   * - m40
     - control
     - ``atc_regs_quota.v:67``
     - ``(new_reserve > new_max) | (reserve_sum_new > SUM_MAX);``
     - ``(new_reserve > new_max) & (reserve_sum_new > SUM_MAX);``
     - regs_limits
     - killed
   * - m41
     - datapath
     - ``atc_regs_quota.v:63``
     - ``assign reserve_sum_new = reserve_sum_reg - {{CLS_W{1'b0}}, old_reserve} +``
     - ``assign reserve_sum_new = reserve_sum_reg - {{CLS_W{1'b1}}, old_reserve} +``
     - regs_limits
     - killed
   * - m42
     - control
     - ``atc_regs_counters.v:60``
     - ``count_en[KIND_BYPASS_COUNT] = ev_lookup_reg & ev_bypass_reg;``
     - ``count_en[KIND_BYPASS_COUNT] = ev_lookup_reg | ev_bypass_reg;``
     - counters_random
     - killed
   * - m43
     - control
     - ``atc_replay.v:333``
     - ``inflight_next[park_slot] = 1'b0;``
     - ``inflight_next[park_slot] = 1'b1;``
     - replay_release_park
     - killed
   * - m44
     - datapath
     - ``atc_replay.v:286``
     - ``reason_stored = (reason_limit && !keep_limit) ? PARK_ROOM : s3_park_reason;``
     - ``reason_stored = (reason_limit || !keep_limit) ? PARK_ROOM : s3_park_reason;``
     - replay_release_park
     - gone
   * - m45
     - datapath
     - ``atc_replay.v:259``
     - ``assign rpq_offer = offer_reg & ~granted_cls_reg;``
     - ``assign rpq_offer = offer_reg | ~granted_cls_reg;``
     - replay_release_park
     - killed
   * - m46
     - control
     - ``atc_tag_decide.v:136``
     - ``limit_reason = (park_reason == PARK_MSHR) || (park_reason == PARK_WBB_CAP);``
     - ``limit_reason = (park_reason != PARK_MSHR) || (park_reason == PARK_WBB_CAP);``
     - replay_class_held
     - killed
   * - m47
     - datapath
     - ``atc_tag_decide.v:106``
     - ``kind = (victim_dirty && wbb_stall) ? KIND_RETURN : KIND_FULL_WRITE;``
     - ``kind = (victim_dirty || wbb_stall) ? KIND_RETURN : KIND_FULL_WRITE;``
     - lru_exact
     - killed
   * - m48
     - control
     - ``atc_learn_sampler.v:207``
     - ``take[j] = match[j] & ~newer_match;``
     - ``take[j] = match[j] | ~newer_match;``
     - policy_exact.pdp
     - killed
   * - m49
     - datapath
     - ``atc_learn_sampler.v:245``
     - ``assign ram_wr_data = clear_busy_reg ? {ROW_W{1'b0}} : row_new;``
     - ``assign ram_wr_data = clear_busy_reg ? {ROW_W{1'b1}} : row_new;``
     - policy_exact.pdp
     - killed
   * - m50
     - control
     - ``atc_learn_hist.v:305``
     - ``found_early_next = walk_finish & (w1_bin_reg != LAST_BIN);``
     - ``found_early_next = walk_finish | (w1_bin_reg != LAST_BIN);``
     - policy_exact.pdp
     - killed
   * - m51
     - datapath
     - ``atc_learn_hist.v:247``
     - ``rec_total_next[h2_cls_reg*TOTAL_W+:TOTAL_W] = {TOTAL_W{1'b0}};``
     - ``rec_total_next[h2_cls_reg*TOTAL_W+:TOTAL_W] = {TOTAL_W{1'b1}};``
     - pdp_cover_edge
     - killed
   * - m52
     - control
     - ``atc_learn.v:223``
     - ``psel_next[c*PSEL_W+:PSEL_W] = psel - 1'b1;``
     - ``psel_next[c*PSEL_W+:PSEL_W] = psel - 1'b0;``
     - policy_exact.drrip
     - killed
   * - m53
     - datapath
     - ``atc_learn.v:321``
     - ``walk_open_reg <= {CLASSES{1'b0}};``
     - ``walk_open_reg <= {CLASSES{1'b1}};``
     - policy_exact.pdp
     - killed
   * - m54
     - control
     - ``atc_maint.v:178``
     - ``if (engine_grant && !resend) begin``
     - ``if (engine_grant || !resend) begin``
     - maint_range
     - killed
   * - m55
     - datapath
     - ``atc_maint.v:174``
     - ``owed_next = owed_reg & ~done_mask;``
     - ``owed_next = owed_reg & done_mask;``
     - maint_range
     - killed
   * - m56
     - datapath
     - ``atc_replay.v:225``
     - ``offer_next       = {CLASSES{1'b0}};``
     - ``offer_next       = {CLASSES{1'b1}};``
     - replay_release_park
     - killed
   * - m57
     - control
     - ``atc_hn_decide.v:57``
     - ``self = caching ? ({{(HN_CNODES - 1) {1'b0}}, 1'b1} << src[HN_CNODE_W-1:0]) : {HN_CNODES{1'b0}};``
     - ``self = caching ? ({{(HN_CNODES - 1) {1'b0}}, 1'b0} << src[HN_CNODE_W-1:0]) : {HN_CNODES{1'b0}};``
     - hn_decision_table
     - killed
   * - m58
     - control
     - ``atc_hn_bib.v:90``
     - ``q_hit = 1'b0;``
     - ``q_hit = 1'b1;``
     - hn_random.few_lines
     - killed
   * - m59
     - control
     - ``atc_hn_memif.v:420``
     - ``if (bib_aw_fire && !aw_bypass_bib) begin``
     - ``if (bib_aw_fire || !aw_bypass_bib) begin``
     - hn_random.few_lines
     - killed
   * - m60
     - control
     - ``atc_hn_tracker.v:568``
     - ``cmp_grant = (cmp_plan[PLAN_M_IF_DIRTY] && snp_dirty_reg[cmp_idx]) ? GRANT_M :``
     - ``cmp_grant = (cmp_plan[PLAN_M_IF_DIRTY] || snp_dirty_reg[cmp_idx]) ? GRANT_M :``
     - hn_random.few_lines
     - killed
   * - m61
     - control
     - ``atc_hn_memif.v:317``
     - ``assign aw_free = (!awvalid_reg || m_axi_awready) && (wq_count_reg < WQ_DEPTH);``
     - ``assign aw_free = (!awvalid_reg) && (wq_count_reg < WQ_DEPTH);``
     - hn_random.few_lines
     - gone
   * - m62
     - control
     - ``atc_hn_intake.v:138``
     - ``push = in_fire && !take_in;``
     - ``push = in_fire && take_in;``
     - hn_errors_request
     - gone
   * - m63
     - control
     - ``atc_hn_tracker.v:431``
     - ``~wr_need_reg & ~wr_out_reg));``
     - ``wr_need_reg & ~wr_out_reg));``
     - hn_random.few_lines
     - killed
   * - m64
     - control
     - ``atc_hn_memif.v:323``
     - ``assign aw_bypass_trk = aw_free && !aw_pick[HN_SID_W] && trk_aw_room && !aw_bypass_bib;``
     - ``assign aw_bypass_trk = aw_free && !aw_pick[HN_SID_W] || trk_aw_room && !aw_bypass_bib;``
     - hn_random.few_lines
     - killed
   * - m65
     - control
     - ``atc_hn_regs.v:191``
     - ``assign s_apb_pslverr = s_apb_psel & s_apb_penable & apb_err_reg;``
     - ``assign s_apb_pslverr = s_apb_psel | s_apb_penable & apb_err_reg;``
     - hn_errors_request
     - killed
   * - m66
     - control
     - ``atc_hn_snoop.v:277``
     - ``dirty_reg[req_id]  <= 1'b0;``
     - ``dirty_reg[req_id]  <= 1'b1;``
     - hn_random.few_lines
     - killed
   * - m67
     - datapath
     - ``atc_hn_intake.v:184``
     - ``entry_reg[1] <= entry_next[1];``
     - ``entry_reg[0] <= entry_next[1];``
     - hn_random.few_lines
     - gone
   * - m68
     - datapath
     - ``atc_hn_pipe.v:433``
     - ``victim = lowest_way(~valid_c);``
     - ``victim = lowest_way(valid_c);``
     - hn_decision_table
     - killed
   * - m69
     - datapath
     - ``atc_hn_tracker.v:417``
     - ``cmp_out_next = (cmp_out_reg & ~cmp_left_oh) | (cmp_grant_oh & {N{cmp_fire}});``
     - ``cmp_out_next = (cmp_out_reg & ~cmp_left_oh) | (cmp_grant_oh | {N{cmp_fire}});``
     - hn_random.few_lines
     - killed
   * - m70
     - datapath
     - ``atc_hn_pipe.v:391``
     - ``uncorr_c = same_row ? {HN_WAYS{1'b0}} : s3_uncorr_reg;``
     - ``uncorr_c = same_row ? {HN_WAYS{1'b1}} : s3_uncorr_reg;``
     - hn_set_b2b
     - gone
   * - m71
     - datapath
     - ``atc_hn_memif.v:261``
     - ``assign bib_slot = HN_BIB_BASE | {{(HN_SID_W - HN_BIB_W) {1'b0}}, bib_aw_idx};``
     - ``assign bib_slot = HN_BIB_BASE | {{(HN_SID_W - HN_BIB_W) {1'b1}}, bib_aw_idx};``
     - hn_random.few_lines
     - killed
   * - m72
     - datapath
     - ``atc_hn_regs.v:220``
     - ``assign ecc_corr_base = ecc_clear ? {CNT_W{1'b0}} : ecc_corr_reg;``
     - ``assign ecc_corr_base = ecc_clear ? {CNT_W{1'b1}} : ecc_corr_reg;``
     - hn_errors_request
     - killed
   * - m73
     - datapath
     - ``atc_hn_intake.v:103``
     - ``assign bad_opcode = (s_req_opcode == REQ_UNDEFINED) ||``
     - ``assign bad_opcode = (s_req_opcode != REQ_UNDEFINED) ||``
     - hn_errors_request
     - killed
   * - m74
     - datapath
     - ``atc_hn_tracker.v:408``
     - ``rd_out_next = (rd_out_reg & ~rd_oh) | (ar_grant & {N{ar_fire}});``
     - ``rd_out_next = (rd_out_reg & ~rd_oh) | (ar_grant | {N{ar_fire}});``
     - hn_random.few_lines
     - killed
   * - m75
     - datapath
     - ``atc_hn_tracker.v:351``
     - ``{N{alloc_fire && !alloc_err}};``
     - ``{N{alloc_fire && alloc_err}};``
     - hn_random.few_lines
     - killed
   * - m76
     - datapath
     - ``atc_hn_tracker.v:338``
     - ``s3_park_oh = s3_oh & {N{!s3_active}};``
     - ``s3_park_oh = s3_oh & {N{s3_active}};``
     - hn_random.few_lines
     - killed
   * - m77
     - control
     - ``atc_hn_pipe.v:520``
     - ``touch  = active && (dec_alloc || hit_any);``
     - ``touch  = active || (dec_alloc || hit_any);``
     - hn_decision_table
     - killed
   * - m78
     - control
     - ``atc_hn_bib.v:180``
     - ``aw_ptr_next = aw_pick + 1'b1;``
     - ``aw_ptr_next = aw_pick + 1'b0;``
     - hn_random.few_lines
     - waived
   * - m79
     - control
     - ``atc_hn_pipe.v:605``
     - ``snp_req_valid = 1'b0;``
     - ``snp_req_valid = 1'b1;``
     - hn_decision_table
     - killed
   * - m80
     - control
     - ``atc_hn_pipe.v:586``
     - ``assign bib_alloc_valid = active && dec_alloc && evict;``
     - ``assign bib_alloc_valid = active && dec_alloc || evict;``
     - hn_decision_table
     - killed
   * - m81
     - control
     - ``atc_hn_pipe.v:406``
     - ``s3_corr_next = s2_valid_reg && (s2_fwd ? fwd_inj_reg && !fwd_inj_double_reg : |dec_corr);``
     - ``s3_corr_next = s2_valid_reg && (s2_fwd ? fwd_inj_reg && fwd_inj_double_reg : |dec_corr);``
     - hn_filter_inject.b2b_single
     - killed
   * - m82
     - datapath
     - ``atc_hn_pipe.v:579``
     - ``init_set_next  = init_done_reg ? init_set_reg : init_set_reg + 1'b1;``
     - ``init_set_next  = init_done_reg ? init_set_reg : init_set_reg - 1'b1;``
     - hn_decision_table
     - killed
   * - m83
     - datapath
     - ``atc_hn_pipe.v:644``
     - ``fwd_row_next = row_new & ~way_mask(inj_double_way);``
     - ``fwd_row_next = row_new | ~way_mask(inj_double_way);``
     - hn_set_b2b
     - killed
   * - m84
     - datapath
     - ``atc_hn_issue.v:77``
     - ``cls_any_idx   = {HN_CLS_W{1'b0}};``
     - ``cls_any_idx   = {HN_CLS_W{1'b1}};``
     - hn_random.few_lines
     - equivalent
   * - m85
     - datapath
     - ``atc_hn_pipe.v:556``
     - ``nru_new = {HN_WAYS{1'b0}};``
     - ``nru_new = {HN_WAYS{1'b1}};``
     - hn_random.few_lines
     - killed
   * - m86
     - datapath
     - ``atc_hn_pipe.v:425``
     - ``nru_c = (s3_ahead_set_reg && fwd_nru_valid_reg) ? fwd_nru_reg : s3_nru_reg;``
     - ``nru_c = (s3_ahead_set_reg || fwd_nru_valid_reg) ? fwd_nru_reg : s3_nru_reg;``
     - hn_perf_alloc
     - killed
