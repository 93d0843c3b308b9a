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

``dv/mutants/draw.py`` reads the unit files of ``rtl/atc_slc.f``, leaving
out the RAM wrappers and the top level. It skips declarations, ``for``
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

==============================================  =======================
Unit files                                      Test
==============================================  =======================
``atc_secded_enc.v``, ``atc_secded_dec.v``      errors
``atc_fe_order.v``, ``atc_resp.v``              random_multi.few_ids
``atc_fe_classq.v``, ``atc_fe_arb.v``,          random_multi
``atc_frontend.v``, ``atc_mshr.v``,
``atc_mshr_entry.v``, ``atc_dwq.v``,
``atc_data.v``, ``atc_memif.v``
``atc_repl.v``, ``atc_tagpipe.v``               lru_exact
``atc_wbb.v``                                   random_multi.hot_lines
``atc_regs.v``                                  regs
==============================================  =======================

More rows are drawn with ``draw.py --add --seed N`` and a seed not used
before. The new rows get the next free IDs, and an ID is never reused.
``--files`` limits a draw to some unit files, which is how a new unit gets
its own rows.

Running the mutants
-------------------

``dv/mutants/run.py`` exports a commit (``HEAD`` unless ``--source`` says
otherwise) into the build folder and first builds it unmutated. Every test
named in the table is run on that baseline, and only the mutants whose test
passes there are run. The others wait until their test passes. A test that
fails on the baseline and is missing from the known-issues list fails the
run.

Each mutant then gets its own copy. The old text is found on its line, or
by its text at the nearest place if the line has moved, and replaced by the
new text. The testbench is built by the Makefile's own Verilator rule and
the test runs with the plusargs of ``dv/tests/list.txt``. A proof task runs
with ``sby`` in the mutated copy instead, and its baseline is the same task
on the unmutated copy. The copy starts
from the baseline's object files, so make compiles only what the mutant
changes, plus the precompiled header and the simulator runtime.

=============  ==========================================================
Result         Meaning
=============  ==========================================================
killed         The test failed: a scoreboard or model error, a bound
               assertion, the testbench watchdog or a simulator stop.
survived       The test passed.
timeout        No result within ten times the baseline run time (at least
               120 s). This is not a kill.
not built      The copy did not build. The row leaves the table.
gone           The old text is no longer in the file. The row leaves the
               table.
equivalent     The mutant was shown to change no behavior at the ports.
waived         Accepted with a written reason. At most two rows may be
               waived.
=============  ==========================================================

``make mutants`` runs every mutant whose test passes, over ``JOBS``
parallel builds of one compile job each. A unit joins when its own test
passes: a row whose test fails unmutated is skipped, and the run names it
and the test. The target fails when a mutant survives or times out and is
neither equivalent nor waived, and when a row has to leave the table. A
killed mutant is one whose test failed or whose proof did not pass. A build
error or a wall-clock time-out is never a kill, but the testbench's cycle
watchdog is.
A single mutant is run with ``run.py --build DIR m07``. ``--record`` writes
the results into the table, and ``--test NAME`` tries the chosen mutants
against another test without recording anything.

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

Results
-------

The lines were drawn from the RTL of commit 622a407. The recorded run used
commit 66f9690. Its RTL had changed since, but every old text was still
there, some on moved lines (the table keeps the drawn line numbers). The regs test
failed unmutated at 66f9690, so the three rows of ``atc_regs.v`` were run at
81fbc59, which holds the RTL as drawn and a passing regs test.

Fourteen mutants survived their first test. Eleven of them were then
tried against the test in the list that aims at the code they break, at
commit 28adbbb. Nine were killed there, and their rows now name that test.
m02 survived that test too, and m08 could not be judged because its test
failed unmutated. The note column of the table gives the first test, the
commit and what stopped each run.

Of the 30 mutants, 25 are killed and 5 survive. None is waived and none
has yet been proved equivalent, so ``make mutants`` fails until the
survivors below are resolved.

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
     - random_multi
     - survived
   * - m03
     - control
     - ``atc_wbb.v:194``
     - ``issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] & valid_reg);``
     - ``issuable[i] = valid_reg[i] && loaded_reg[i] && !issued_reg[i] && ~|(wait_reg[i] | valid_reg);``
     - random_multi
     - killed
   * - m04
     - control
     - ``atc_tagpipe.v:278``
     - ``s2_inst_bypass_next = 1'b0;``
     - ``s2_inst_bypass_next = 1'b1;``
     - lru_exact
     - survived
   * - m05
     - control
     - ``atc_tagpipe.v:526``
     - ``s3_evict_dirty = (do_alloc | do_full) & victim_dirty;``
     - ``s3_evict_dirty = (do_alloc) & victim_dirty;``
     - lru_exact
     - killed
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
     - random_multi
     - survived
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
     - regs
     - survived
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
     - killed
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
     - killed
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
     - killed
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
     - random_multi.few_ids
     - survived

Survivors
---------

m02 (``atc_data.v``)
   The corrected-error event fires on every read instead of only on reads
   with a corrected word. random_multi never reads the ECC counters, and
   errors counts exactly two reads that both carry a corrected word, so the
   extra events are not seen. A test is missing that reads clean lines (and
   merges partial writes into corrupted words) inside the counting window
   and expects ECC_CORR to stay at zero, or that checks ECC_CORR, ECC_UNCORR
   and IRQ_STATUS are zero at the end of a random run without injected
   errors.

m04 (``atc_tagpipe.v``)
   The default of ``s2_inst_bypass_next`` becomes 1. We believe this is
   equivalent. The default only reaches S3 together with an operation that
   is not an install, and every reader of ``s3_inst_bypass_reg`` is gated by
   ``do_install``, which needs an install in S3. An eqy proof has not been
   run yet.

m08 (``atc_fe_arb.v``)
   The round-robin mask is set to all ones on every traffic grant, so the
   class arbiter becomes a fixed priority to the lowest class. Data and
   order stay correct, so random_multi passes. A test is missing that keeps
   several classes requesting at once and checks that each class is granted
   within 16 grants. The isolation tests would be the natural home, but
   isolation.lru failed unmutated at 28adbbb.

m11 (``atc_regs.v``)
   The init sweep counter advances on ``maint_req_valid || maint_req_ready``
   instead of both. We believe this is equivalent at 81fbc59.
   ``maint_req_ready`` is the arbiter's maintenance grant, which needs
   ``maint_req_valid``, and during the init sweep maintenance wins every
   cycle unless the data write queue is full, which cannot happen before
   traffic is admitted. The sweep on a policy change at later commits gives
   the arbiter more cases, so the argument must be checked again there, and
   an eqy proof has not been run.

m30 (``atc_resp.v``)
   After a grant the round-robin pointer keeps the granted tracker in the
   upper group, so it can be answered again before the trackers above it.
   A tracker is cleared when it is scheduled, so this only matters when it
   becomes ready again before any other grant. The Interface specification
   leaves the order of responses to different IDs free, so no test can fail
   on the order itself. A test is missing that bounds the wait of every
   ready ID when many IDs are ready together. This row is a candidate for a
   waiver.
