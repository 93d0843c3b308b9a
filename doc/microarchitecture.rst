Microarchitecture
=================

The slice has one clock and one synchronous active-low reset. Requests are
queued per class in the front end and issued one a cycle into the tag
pipeline. Its third stage (S3) takes every decision that orders accesses to
one line, and broadcasts the outcome to every other unit on the S3 bus. The
other units are queues and datapaths around that point. The top level
``atc_slc`` only wires units together. Shared constants are in
``rtl/atc_defs.vh``. A line address (``laddr``, 39 bits) is ``{tag, set}``,
address bits [47:9]. The set index is ``laddr[SET_W-1:0]``. The downstream
address of a line is ``{laddr, slice_id, 6'b0}``.

Units
-----

=================  ===============================================================
Module             Owns
=================  ===============================================================
``atc_frontend``   AR/AW/W acceptance, a holding buffer per address channel
                   (``atc_fe_hold``), read tracker (64), write tracker (32),
                   their class quotas (``atc_fe_quota``), write data buffer
                   (32 lines and strobes), per-ID order links, per-class
                   queues, per-class return queues, issue arbiter, data write
                   queue credits
``atc_tagpipe``    S1 to S3, tag RAM, state RAM, same-set forwarding, S3
                   decision, the replacement engine ``atc_repl``
``atc_mshr``       32 MSHRs, address CAM, pending-way masks, line buffers with
                   byte masks, fill and copy requests (an ``atc_mshr_queue``
                   each), install requests, waiter counts, poison table
``atc_data``       four data banks with SECDED, stages D1 to D4, data write
                   queue, write-back buffer writes
``atc_wbb``        write-back buffer (16), its CAM, downstream write requests,
                   copies into MSHRs, class caps and maintenance partition
``atc_memif``      downstream AR/R/AW/W/B
``atc_resp``       per-entry response state, read reorder buffer, copy engine,
                   R and B schedulers
``atc_regs``       APB4 register file, error log, init and state sweeps, the
                   lookup counters (``atc_regs_counters``) and the three quota
                   arrays (``atc_regs_quota``)
``atc_maint``      maintenance commands: one lookup per line, retries of
                   lines that wait, the done rule
``atc_replay``     replay queue (8): parked requests, their reasons and
                   wake-ups, per-line order, the limit part
``atc_learn``      DRRIP selectors, class LFSRs, PDP sampler, histograms and
                   protecting distances
=================  ===============================================================

Pipeline timing
---------------

=======  ============================================================
Cycle    Work
=======  ============================================================
A        Arbiter picks one operation, registered into ``iss_*``
S1       Tag and state RAM read address is ``iss_laddr``'s set
S2       RAM rows out, forwarded from the write in flight, tags
         compared, MSHR and write-back buffer CAMs and the replay
         queue searched, write data buffer read address presented
S3       Decision, corrected for the operation one ahead, RAM rows
         written, S3 bus valid, write data buffer data valid
D1       Data bank read (set, way) and queued-write forwarding
D2       Bank data registered
D3       SECDED correction, read data to the responses unit
D4       Partial-write merge and re-encode, every array write pushed
         to the data write queue in S3 order
=======  ============================================================

An unloaded read hit is accepted at clock edge 0, issued at edge 1, and its
data reaches the R output register at edge 7, so RVALID is seen in the eighth
cycle after the AR handshake.

Acceptance
----------

AR and AW each pass a two-entry holding buffer on their way into the
trackers. At most one request a channel enters a tracker in a cycle. The
candidates are the waiting entries and the request of this cycle's
handshake, in age order, and the oldest one whose class may take a tracker
goes. The younger entry may go ahead of the older one only when their IDs
differ, and the new request only when no waiting entry carries its ID. We
compare no classes, because a waiting entry of the new request's class
cannot go either. With the buffer empty a request enters in its handshake
cycle, so the timing above holds. A request that enters a tracker has its
order links formed and its class queue pushed, and ``rd_alloc_*``/
``wr_alloc_*`` report it one cycle later. Because same-ID requests never
overtake each other, the links follow acceptance order.

The quota answer ``may_take`` (one bit a class) is a flop computed in the
previous cycle. Each quota unit keeps the per-class counts, the free count
and the sum of unused reserves in flops. It compares each count moved by -1,
0 and +1 against the reserve and maximum, and the cycle's single allocation
and release only select among those results. These comparisons and the pool
margin come from ``atc_quota_terms``, which the MSHR file uses as well, there
with counts moved by -2 to +1. Entry classes are kept in the
quota unit, so a release needs only the tracker index. The answer also
requires a free tracker, which the reserves alone do not guarantee after
software has raised one. A written maximum is used one cycle after the
register, as in the MSHR file. A written reserve reaches the shared-pool part
a cycle later, because the sum is registered.

ARREADY, AWREADY and the room bits are flops too, computed from the state
after this cycle's moves and the quota answer for the next cycle:

====================  ==========================================================
Output                High in the next cycle when
====================  ==========================================================
``s_axi_arready``     the buffer will hold at most one entry, or two of which
                      one will enter a tracker
``s_axi_arroom[c]``   the buffer will be empty and class ``c`` may take a
                      tracker
====================  ==========================================================

The write channel is the same. Both are gated with ``accept_en``. While
anything waits, every room bit is low, even for a class that could enter,
because the request presented might carry the waiting entry's ID. An
interconnect that presents only requests whose room bit is set keeps the
buffer empty, and the bits are then exact. For example, with class 3 at its
maximum a class 3 read waits in the buffer. A class 5 read with another ID
presented in the next cycle enters at once, but ``s_axi_arroom[5]`` was low.

The W queue is written at the AW handshake and holds 34 writes, the 32
trackers and the two buffer entries. A write's tracker index is filled in
when it enters a tracker, and WREADY stays low while the write at the head
has none, so a waiting write holds back its own beats and those of later
writes. This cannot deadlock under the register rules. A write waits either
at its class's maximum or for the shared pool. In the first case every
tracker of its class belongs to an older write. In the second, writes that
pass it cannot take pool entries, so the trackers held above the reserves
belong to older writes. Either way older writes, whose beats come first,
free what it waits for.

Operations
----------

``iss_op`` is one of ``OP_READ``, ``OP_WRITE``, ``OP_INSTALL``, ``OP_MAINT``
and ``OP_INIT``. ``iss_idx`` is the read tracker index, the write tracker
index or the MSHR index. ``iss_laddr`` is the request's line (for
``OP_INSTALL`` the front end drives zero and the tag pipeline takes the line
from ``inst_lk_*``). ``iss_full`` marks a write whose 64 strobes are all set.

S3 bus
------

Every signal below is combinational in S3 and sampled by its consumers at the
end of the cycle. ``s3_valid`` is high once for every issued operation.

=====================  =========================================================
Signal                 Meaning
=====================  =========================================================
``s3_op``, ``s3_cls``  Operation, class
``s3_laddr``           Line of the operation (the install's line for installs)
``s3_idx``             Tracker index or MSHR index, as ``iss_idx``
``s3_full``            Write with all strobes set
``s3_kind``            ``KIND_HIT``: line valid in ``s3_way``.
                       ``KIND_ALLOC``: miss, MSHR ``s3_mshr`` allocated with the
                       reserved way ``s3_way`` (a read waits on it, a partial
                       write merges its bytes into it).
                       ``KIND_MERGE``: miss on a line pending in MSHR
                       ``s3_mshr``; a read waits on it, a write merges bytes.
                       ``KIND_FULL_WRITE``: full-line write miss, installed at
                       once in ``s3_way`` as valid and dirty, no MSHR.
                       ``KIND_BYPASS``: no eligible way. A read allocates bypass
                       MSHR ``s3_mshr``. A write takes write-back buffer entry
                       ``s3_wbb_idx`` with its strobes.
                       ``KIND_RETURN``: nothing changed. With ``s3_park`` the
                       request waits in the replay queue, otherwise it goes
                       back to the head of its class queue.
                       ``KIND_INSTALL``: install of MSHR ``s3_idx`` in ``s3_way``
                       (no way for a bypass MSHR). The entry leaves the CAM.
                       ``KIND_OTHER``: maintenance and init rows.
``s3_way``             Way of a hit, an allocation, a full write or an install
``s3_mshr``            MSHR allocated or merged into
``s3_evict``           An allocation or full write replaced a valid line
``s3_evict_dirty``     That line was dirty; it goes to write-back buffer entry
                       ``s3_wbb_idx``, read from the array in D1
``s3_evict_laddr``     Line replaced
``s3_wbb_idx``         Write-back buffer entry taken (dirty victim or bypassed
                       write); the buffer's ``wbb_free_idx``
``s3_inst_resp``       From the MSHR file, by ``s3_idx``: the fill status of an
                       install. A non-OKAY install writes no tag.
``s3_inst_dirty``      From the MSHR file: the entry holds merged write bytes
``s3_inst_data``       From the MSHR file: the complete line of the install
``s3_park``            With ``KIND_RETURN``: the request waits in the replay
                       queue
``s3_park_reason``     Why a read or write did not complete (``PARK_*``), also
                       when it went back to its class queue
``s3_park_arg``        The buffer entry of ``PARK_WBB_PARTIAL`` or the MSHR of
                       ``PARK_BYPASS_WRITE``
``s3_park_line``       With ``PARK_LINE``: the replay entries it waits behind
``s3_park_mshr``,      With a park on ``PARK_MSHR`` or ``PARK_WBB_CAP``: the
``s3_park_wbb``        request needs an MSHR (a read, or a partial write with
                       a victim way), a write-back buffer entry (a dirty
                       victim or a bypassed write), or both
``s3_replay``          The operation was issued from replay entry
                       ``s3_rpq_idx``
``s3_copy``            With an MSHR allocation (``KIND_ALLOC`` or a read's
                       ``KIND_BYPASS``): the MSHR is filled from write-back
                       buffer entry ``s3_copy_idx``
=====================  =========================================================

S3 decision
-----------

A read or write that cannot complete parks in the replay queue. The checks
below are taken in this order, and the first that applies decides.

=========================  ====================================================
Condition                  Outcome
=========================  ====================================================
An older replay entry      ``PARK_LINE``. A new request waits behind every
holds the line             parked request of its line, a replay only behind
                           those parked before it.
The line hits a valid way  Hit
The line is in an MSHR     Merge. A write that meets a bypass MSHR parks with
                           ``PARK_BYPASS_WRITE``.
The newest buffer entry    ``PARK_WBB_PARTIAL``
of the line is partial
No MSHR for the class      ``PARK_MSHR``. This includes a free MSHR while an
                           older limit entry of the class claims one.
No buffer entry for a      ``PARK_WBB_CAP``, with the same rule for an older
dirty victim or a          limit entry of the class that claims a buffer entry
bypassed write
Otherwise                  Allocate, full write or bypass. A read or a partial
                           write whose newest buffer entry is whole allocates
                           with ``s3_copy``.
=========================  ====================================================

A full-line write that misses never waits for the MSHR rule, since it takes
no MSHR, and a write that bypasses takes a new buffer entry even when its line
has one. A replay always keeps its entry. A new request parks only when a
replay entry is free, its class holds fewer than four entries
(``rpq_cls_room``) and, for ``PARK_MSHR`` and ``PARK_WBB_CAP``, the limit
part has room. Otherwise it goes back to its class queue. A limit park also
reports with ``s3_park_mshr`` and ``s3_park_wbb`` what the request needs,
whichever check stopped it, because a read with a dirty victim that parks
for an MSHR will want a buffer entry too.

Replacement state, counters and draws change only when a lookup completes, so
a request that parks any number of times is counted once.

Hazard rules
------------

* The MSHR CAM and pending masks read in S2 miss the effect of the operation
  in S3 in the same cycle. S3 corrects them: an allocation by the previous
  operation adds its line and way, an install by it removes its line.
* Tag and state rows are forwarded into S2 from the row written in the
  previous cycle, and S3 corrects for the row written by the operation one
  ahead, so back-to-back operations on one set see each other.
* The write-back buffer answer read in S2 misses an entry that the operation
  in S3 creates. S3 takes that entry as the newest of the line: a dirty victim
  or a cleaned line whose way the lookup hit in S2 is whole, and a bypassed
  write to the same line is partial.
* The replay queue search in S2 misses the park or the leave of the operation
  in S3. S3 adds the entry that the operation one ahead parked anew on the
  same line (for a new request only, because it is younger than any replay)
  and removes the entry that the operation one ahead let go.
* MSHR entries enter and leave the CAM only in S3 (allocation and install).
  Every MSHR, also a bypass MSHR or one whose fill failed, is retired by its
  install operation. It stays allocated, and counted against its class, until
  that install has passed S3 and its waiting reads have been copied.
* Every data array write is pushed into the data write queue from D4, in S3
  order. The D4 line of every write is forwarded into operations on the same
  set and way in D1, D2 and D3, and a D1 read takes the newest queued write of
  its set and way.
* A write is not issued while an older write with the same ID to the same
  line has not passed S3 without returning.
* Installs and replays are never held by a class hold. Maintenance and init
  requests come from ``maint_req_*``. During the init sweep nothing else is
  issued.

Replay queue
------------

``atc_replay`` holds up to eight parked reads and writes. An entry keeps its
tracker index, class, line, reason and the argument of the reason, and a
matrix records which entries parked before it, which of those have its class,
and which of those it waits behind on its line. An entry parked on a class
limit also keeps the resources it needs (``s3_park_mshr``, ``s3_park_wbb``),
and we say it claims them. An entry keeps its slot and its age until a
replay of it passes S3 without parking again. A replay that parks again may
change its reason, and its claims are taken afresh.

Wake-ups are levels checked every cycle where the reason allows it, so a
release in the same cycle as a park is never lost.

======================  =======================================================
Reason                  The entry is ready when
======================  =======================================================
``PARK_MSHR``,          for each resource it claims: the class may take a
``PARK_WBB_CAP``        free one (``mshr_free_valid`` and
                        ``mshr_alloc_ok[cls]``, or ``wbb_free_valid`` and
                        ``wbb_alloc_ok[cls]``), and no older entry of its
                        class claims the same resource
``PARK_WBB_PARTIAL``    the ``wbb_valid`` bit of its buffer entry has been low
                        in some cycle since the park
``PARK_BYPASS_WRITE``   the install of its MSHR has passed S3
``PARK_LINE``           every entry it waits behind has left
======================  =======================================================

The two event reasons are kept in a sticky bit. A buffer entry cannot be taken
again in the cycle of the park (S3 serves only the park), and its valid bit is
sampled from that cycle on, so the drop of the bit is always seen.

Every class offers the arbiter its oldest ready entry, from registers. The
arbiter grants one in the class turn, after the class's install and before
its returned or new requests. The entry is marked in flight, and the class's
offer is dropped for one cycle because it was built before the grant. A grant
reaches S3 three cycles later with ``s3_replay``.

S3 blocks a lookup of a class from an MSHR with ``rpq_mshr_block`` while an
older limit entry of the class claims one, and from a buffer entry with
``rpq_wbb_block`` in the same way. Because the claims and not the reason
decide, a miss with a dirty victim keeps both resources reserved while it
waits for either of them. If the reason decided, such a miss could
alternate between ``PARK_MSHR`` and ``PARK_WBB_CAP`` on its replays, and a
streaming class could take each resource in turn while the miss waited for
the other, for as long as the stream lasted.

Entries parked with ``PARK_MSHR`` or ``PARK_WBB_CAP`` form the limit part.
A new request parks there only while it holds fewer than four entries.
Independently, a class starts a park of any reason only while it holds fewer
than four entries, so one class that streams misses always leaves four
entries to the others. We count the entries of every class in registers,
and ``rpq_cls_room`` is read from these counts, so it includes every park
and leave of earlier cycles and adds only a 16-to-1 select to S3. A new
request that finds no entry it may use goes back to its class queue. We keep
the reason of that return per class and release the class with
``rpq_release`` as a level:

* ``PARK_MSHR``: the class may allocate a free MSHR and has no entry that
  claims one, or the limit part holds fewer than four entries, an entry is
  free and the class holds fewer than four.
* ``PARK_WBB_CAP``: the same with the buffer.
* Any other reason: an entry is free and the class holds fewer than four.

A replay may find its class at a limit while four entries already wait on
limits, for example a read that waited behind its line and now needs an
MSHR. Going back to the class queue would let the requests parked behind it
on its line pass it, so it keeps its entry with the limit reason and is
counted with the others. The count can then reach eight, and new limit parks
wait until it is below four again. Such a replay takes its claims like any
other limit park, so the oldest-first wake-up above holds for it too.

For example, class 2 runs at its MSHR maximum. Its miss A parks with
``PARK_MSHR``, a read B of the line of A parks behind it with ``PARK_LINE``,
and a later hit of class 2 completes at once. When an MSHR of class 2 is
installed and copied out, A is the oldest entry of its class waiting for an
MSHR and becomes ready. A new miss of class 2 that reaches S3 first parks
behind A, because A is older. A allocates and leaves, B becomes ready, and B
merges into the MSHR of A.

A second example shows why both claims are kept. Class 3 is at its MSHR
maximum and at its buffer cap. Its read A misses with a dirty victim and
parks with ``PARK_MSHR``, claiming an MSHR and a buffer entry. A freed MSHR
of class 3 does not wake A while the buffer is still at the cap, and a later
class 3 read with a clean victim finds ``rpq_mshr_block`` set and parks
behind A, or goes back to its class queue. A later full-line write of class
3 with a dirty victim finds ``rpq_wbb_block`` set in the same way. Once both
an MSHR and a buffer entry of class 3 are free, A replays and allocates
both.

Interfaces
----------

Front end and tag pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

``iss_*`` is registered in the front end. ``wdb_rd_en``/``wdb_rd_idx`` are
driven by the tag pipeline in S2 for a write, and ``wdb_rd_data``/
``wdb_rd_strb`` are valid in the next cycle (S3). The MSHR file and the data
unit take the write data from there. ``inst_grant_valid``/``inst_grant_idx``
are combinational from the arbiter in cycle A, so the MSHR file never offers a
granted install again. ``inst_req[c]`` with ``inst_req_idx[c*5 +: 5]`` offers
one complete MSHR of class ``c``.

``dwq_credit_ret`` (0 to 2 a cycle) returns data write queue credits. Every
``OP_WRITE`` and ``OP_INSTALL`` takes one credit at issue. The data unit
returns it when the operation's array write drains into a bank, or at D4 when
the operation writes nothing (return, merge, bypass, failed or bypass
install). ``dwq_drain_req`` asks the arbiter to leave the next slot empty.

``iss_replay``/``iss_rpq_idx`` mark an operation issued from a replay entry.
It carries the entry's tracker index, and the front end reads its line from
the tracker as for a new request.

Lookups
~~~~~~~

``s2_lk_laddr`` is the S2 line. The MSHR file answers combinationally with
``mshr_lk_hit``/``mshr_lk_idx``/``mshr_lk_bypass`` and ``mshr_lk_pend``, the
reserved ways of that set. ``inst_lk_idx`` (S1, from ``iss_idx``) returns the
install's line, way and bypass flag. ``mshr_free_valid``/``mshr_free_idx``
name an entry that an allocation may take in this cycle, and
``mshr_alloc_ok[c]`` says whether class ``c`` may allocate under its quota.
The write-back buffer answers ``wbb_lk_hit``/``wbb_lk_idx`` (newest entry of
the line)/``wbb_lk_full``, and offers ``wbb_free_valid``/``wbb_free_idx``.
``wbb_alloc_ok[c]`` says that class ``c`` may take an entry and
``wbb_maint_ok`` that a maintenance clean may (see the buffer's limits
below). Both are combinational from the buffer's counts and already include
a free entry.

The replay queue answers the S2 line combinationally with ``rpq_lk_match``,
the entries on that line parked before the operation (all entries for a new
request). In S3 it gives ``rpq_free_valid``/``rpq_free_idx``,
``rpq_limit_room`` and, from ``s3_cls``, ``rpq_mshr_block`` and
``rpq_wbb_block``: an older entry of the class waits for an MSHR or a buffer
entry.

Fill and write-back
~~~~~~~~~~~~~~~~~~~

The MSHR file asks for fills on ``fill_req_*`` (valid/ready). The memory
manager returns beats on ``fill_*`` with the MSHR index, the beat number and
the response, in any order between MSHRs. Fill beats never overwrite bytes
that a write merged. The write-back buffer asks for downstream writes on
``wb_req_*``; the memory manager asks for each W beat on ``wb_rd_en``, the
buffer grants it on ``wb_rd_ready`` and the beat comes one cycle after the
grant. Each B is reported on ``wb_done_*``. A bypassed write's B is passed on
as ``wbb_bdone_*``.

An MSHR allocated with ``s3_copy`` is filled from buffer entry
``s3_copy_idx`` instead of memory. The MSHR file keeps copy requests in
allocation order in a queue of their own and offers the oldest on
``wbcp_req_*``. The buffer grants it once the entry's data has been written
by the data unit (D4 of the operation that took the entry) and returns the
whole line one cycle later on ``wbcp_valid``/``wbcp_mshr``/``wbcp_data``.
The MSHR merges it like both fill beats with OKAY, under its write bytes.
A line that is in the poison table when the copy arrives marks the MSHR
poisoned then, because the data unit reports a poisoned victim only in D4,
after an MSHR allocated right behind the eviction has passed S3.

The buffer RAM has one read port for the W beats and the copies. When both
ask in one cycle the side that was not granted last wins, so a waiting
request is granted in the next cycle at the latest. For example, while
several MSHRs copy from loaded entries and a write-back sends its two W
beats, the grants alternate copy, beat, copy, beat, so neither side waits
more than one cycle.

Write-back buffer entries
~~~~~~~~~~~~~~~~~~~~~~~~~

An entry is taken in S3 (``s3_wbb_idx``) by a dirty victim, a maintenance
clean or a bypassed write, loaded by the data unit on ``wbb_wr_*`` and
offered downstream oldest first, never while an older entry of its line
waits for its B. After its B the entry stays in the CAM, so that a miss can
still copy it, until nothing needs it:

* no copy from it is waiting for the read port,
* no copy is being allocated from it in S3,
* no read or write in S2 that missed in the tags (``s2_tag_hit`` low) holds
  its line, and no such request is in S3 unless S3 made it a hit.

A lookup that hits in a way ignores the entry, so a cleaned line that is
read every cycle does not keep its entry. The buffer registers the issue
(``iss_valid``, ``iss_op``) to know what sits in S2. One entry leaves a
cycle, the lowest first. An entry with nothing holding it leaves in the
cycle of its B. ``wbb_valid`` falls and ``wbb_freed`` pulses in the first
cycle the entry is out of the CAM. ``wbb_unacked`` marks the entries that
still wait for their B, which is the set the maintenance done rule needs,
since ``wbb_valid`` may now stay high after a B.

Each entry is charged to maintenance when its S3 operation is ``OP_MAINT``
and to ``s3_cls`` otherwise. The limits are checked against the counts of
entries in the CAM:

====================  =========================================================
Answer                Condition
====================  =========================================================
``wbb_alloc_ok[c]``   a free entry, class ``c`` holds fewer than ``WB_CAP``,
                      and all classes together hold fewer than
                      ``16 - WB_MAINT``
``wbb_maint_ok``      a free entry, and maintenance holds fewer than
                      ``WB_MAINT``
====================  =========================================================

A lowered limit takes no entry away. The count stays above it until enough
entries leave.

Register file
~~~~~~~~~~~~~

``atc_regs`` decodes an APB access in its setup phase. The read data and the
PSLVERR answer are registered there, and a write is committed at the end of
the access phase, so every access completes without wait states. The refusal
rules of the interface specification are all checked in the setup phase.

The 64 lookup counters are kept in ``atc_regs_counters``. A read or write
lookup that completes on the S3 bus (any kind but ``KIND_RETURN``) is
registered first, and the counters of its class are incremented in the next
cycle. An APB write to a counter in that same cycle clears it and takes
precedence over the increment.

``MSHR_QUOTA``, ``RD_QUOTA`` and ``WR_QUOTA`` are three instances of
``atc_regs_quota`` that differ only in their parameters:

=================  ========  ==============  ================================
Instance           Field     Outputs         MAX limit
=================  ========  ==============  ================================
``u_mshr_quota``   6 bits    ``cfg_mshr_*``  none beyond the field (63)
``u_rd_quota``     7 bits    ``cfg_rd_*``    64 read trackers
``u_wr_quota``     6 bits    ``cfg_wr_*``    32 write trackers
=================  ========  ==============  ================================

Each instance keeps the sum of its sixteen reserves in a register. An
accepted write moves the sum by the new reserve minus the old one, so the
check of a write needs one subtraction and one addition instead of a
sixteen-input adder on the APB path. For example, with every reserve at its
reset value of 1 the sum is 16, and a write of 0x00004028 (MAX 64, RESERVE
40) to ``RD_QUOTA[3]`` is checked as 16 - 1 + 40 = 55, which is within 63.

``WB_CAP`` and ``WB_MAINT`` are checked against each other: a write of one is
compared with the current value of the other, so software that raises one
and lowers the other must lower first. ``cfg_wb_cap`` and ``cfg_wb_maint``
go to the write-back buffer.

``accept_en`` opens the upstream port. It needs ``STATUS.READY``, no sweep
and no sampler history clear (``lrn_init_busy``) in progress, and
``CTRL.QUIESCE`` clear. ``STATUS.READY`` is set once the init sweep after
reset has passed S3 and ``lrn_init_busy`` is low, which in the 128 KiB build
is decided by the 512 history rows, not by the 128 sets. After a policy
change the state sweep and the history clear run again, and
``STATUS.STATE_RESET`` stays set until both have ended. A write of a new
policy while either runs is refused, even when ``CTRL.QUIESCE`` is set and
the slice is idle.

Maintenance
~~~~~~~~~~~

``atc_maint`` sits between the register file's sweep rows, which always win,
and the front end's maintenance port. A maintenance lookup carries its
command in ``maint_req_idx``, which the front end passes on as ``iss_idx``:
``{OP, WAY}`` in set/way form, ``{2'b00, 2'b00, OP}`` in range form (a zero
in bits [5:4] marks the range form, since OP 0 is never issued). In S3 a
clean of a valid dirty line sets ``s3_evict_dirty`` with the line in
``s3_evict_laddr`` and clears the dirty bit, so the data unit reads the line
in D1 and the write-back buffer takes it as it takes a dirty victim. An
invalidate clears the valid bit and sets ``s3_evict``. A line that is pending,
or a clean with no buffer entry, returns to the engine, never to a class
queue. When the last lookup has completed, the engine takes the buffer's
``wbb_valid`` mask and waits for a B on each of those entries.

Policy learning
~~~~~~~~~~~~~~~

``atc_learn`` keeps, per class, the DRRIP selector, the 16-bit LFSR, the PDP
sampler, the histograms and the protecting distance. It offers the tag
pipeline, combinationally from its registers, ``lrn_psel_msb`` (the selector's
top bit), ``lrn_brrip_hit`` and ``lrn_pdp_age`` (the result that the class's
next draw would give) and ``lrn_pd``. The tag pipeline raises ``s3_draw``
with ``s3_valid`` when the operation in S3 consumes a draw of ``s3_cls``: a
BRRIP insertion, or any completed lookup under PDP. The class LFSR steps at
the end of that cycle, so the next operation of the class sees the next
draw. Selector updates and epoch counts are taken from the S3 bus in the
same cycle, so the next S3 operation sees them too. ``lrn_clear`` from the
register file returns every learned value to its reset state when the policy
changes. A policy change also starts a sweep of ``OP_STATE`` rows, which
rewrite each set's state row and keep its tags.

PDP learning runs behind S3 and never holds it up. A completed lookup of a
class in a sampled set under PDP is registered at the end of its S3 cycle
into the sampler (``atc_learn_sampler``), then passes to the histograms
(``atc_learn_hist``). The sampler keeps one row per sampled set and class in
a 1R1W RAM of 512 rows, addressed by ``{set[SET_W-1:SET_W-5], class}``. A
row is 344 bits: the access count ``n`` in bits [343:336] and 16 slots of 21
bits, slot ``j`` in bits [21j+20:21j] as ``{valid, partial tag, count}``.

=====  ==============================================================
Cycle  Work
=====  ==============================================================
P1     Row read
P2     Row registered, or replaced by the row that P3 writes in this
       cycle or wrote in the previous one
P3     16 partial tags compared, newest match taken and invalidated,
       bin computed, new sample inserted, row written back
H1     Histogram bin read in the class's recording buffer
H2     Bin incremented and written back, epoch closed on its last
       access
=====  ==============================================================

The read in P1 cannot see the writes of the two accesses ahead of it, since
P3 writes in the same cycle as the read and in the cycle after. We compare
addresses in P1 and register the two select bits, so P2 only has a three-way
mux in front of its row register. The row forwarded from P3 is the longest
path into P2, and it ends at that register. The compare, the pick,
the bin subtract and the write-back all sit in P3, which starts from flops.
The bin goes to the histograms through the H1 register.

Slots are filled in index order at counts that are multiples of four, so
slot ``n[5:2]`` (with the count before the increment) holds the newest
sample and slot ``n[5:2] - a`` is ``a`` samples older. A match is taken
unless a younger slot matches too, which needs no subtract on counts. In a
history that started cleared, one partial tag is never valid in two slots,
because every access invalidates its match before it may insert, and the
checker asserts this. The bin is ``d - 1 = n - n_slot`` with ``d`` from 1 to
64, so six bits of the subtract are enough. For example, with ``n = 69``
before the access and a match in slot 15 written at count 60, the reuse
distance is 10 and bin 9 is incremented. The count becomes 70, which is not
a multiple of four, so nothing is inserted.

The sampler clears its own RAM. After reset and on ``lrn_clear`` a row
counter writes one empty row a cycle, 512 cycles in both builds, and
``lrn_init_busy`` stays high until the last row is written. The register
file keeps the port closed meanwhile. In the 128 KiB build the set sweep
ends after 128 cycles, so this counter decides when the slice opens.
Sampled accesses that still arrive during the clear are dropped and flagged
by the checker. The histograms need no sweep, because a valid bit per bin
(2,048 flops) is cleared in one cycle and an unwritten bin reads as zero.

Each class has two histogram buffers. While a class records epoch k + 1 in
one, the walker reads the frozen epoch k in the other, one bin a cycle from
distance 1, until the running sum reaches ``COVER/16`` of the epoch's
reuses, at distance 64 at the latest. The result waits in the class's pending
register and becomes ``PD`` with the class's last sampled access of epoch
k + 1. Walks of several classes queue in the order their epochs closed.

Responses
~~~~~~~~~

The front end reports every request as it enters a tracker on
``rd_alloc_*``/``wr_alloc_*`` (``*_err`` non-zero for a burst or a slice mismatch, the
response to give) and keeps the per-ID order. ``rd_head``/``wr_head`` mark
entries whose older same-ID entries have all been sent. The responses unit
reports ``rd_sent``/``wr_sent`` when an entry's response (its last beat) has
entered the output register, which frees the entry and makes its successor
head in the next cycle. Read data arrives from D3 (``d3_rd_*``) or is copied
from an MSHR (``mshr_done``, ``copy_rd_*``, ``copy_done_*``). An MSHR
raises ``mshr_done`` only once its install has passed S3. Reads are therefore
answered after the line is visible in the tag array, so a requester that
waits for each response before the next request always finds its line
installed, and every lookup outcome can be predicted exactly. Write
completions arrive from D4 (``d4_wr_*``), from installs on the S3 bus (writes
that merged into that MSHR, with the install's status) and from the
write-back buffer (``wbb_bdone_*``).

Signals between units for the replay queue, the buffer copy and the quotas
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  ===============  ===================================
Signal                     From, to         Meaning
=========================  ===============  ===================================
``cfg_rd_reserve``,        registers,       ``RD_QUOTA`` fields, 7 bits a class
``cfg_rd_max``             front end
``cfg_wr_reserve``,        registers,       ``WR_QUOTA`` fields, 6 bits a class
``cfg_wr_max``             front end
``cfg_wb_maint``           registers,       ``WB_MAINT``, entries kept for
                           buffer           maintenance write-backs
``s_axi_arroom``,          front end,       registered room bits, one a class
``s_axi_awroom``           port
``lrn_init_busy``          learning,        the sampler histories are being
                           registers        cleared; the port stays closed
``wbb_maint_ok``           buffer, tag      a maintenance clean may take an
                           pipeline         entry of the maintenance partition
``s2_tag_hit``             tag pipeline,    the S2 read or write hit a valid way
                           buffer           (after forwarding); only a miss
                                            that matches a buffer entry holds
                                            it
``s3_park``                tag pipeline,    with ``KIND_RETURN``: the request
                           all              waits in the replay queue; low
                                            means it went back to its class
``s3_replay``,             tag pipeline,    the operation in S3 was issued from
``s3_rpq_idx``             replay queue     replay entry ``s3_rpq_idx``
``s3_copy``,               tag pipeline,    with an MSHR allocation: the MSHR is
``s3_copy_idx``            MSHR file,       filled by copying buffer entry
                           buffer           ``s3_copy_idx``, never fetched
``wbcp_req_*``             MSHR file,       valid/ready copy request: MSHR
                           buffer           ``wbcp_req_mshr`` from entry
                                            ``wbcp_req_wbb``
``wbcp_valid``,            buffer,          the copied line, one cycle, merged
``wbcp_mshr``,             MSHR file        under the MSHR's write bytes like
``wbcp_data``                               both fill beats with OKAY
``s3_park_reason``,        tag pipeline,    why a lookup did not complete, the
``s3_park_arg``,           replay queue     buffer entry or MSHR it waits for,
``s3_park_line``                            the entries it waits behind
``iss_replay``,            front end, tag   the issued operation comes from
``iss_rpq_idx``            pipeline         replay entry ``iss_rpq_idx``
``s2_lk_replay``,          tag pipeline,    line search of the S2 operation
``s2_lk_rpq_idx``,         replay queue     and its answer
``rpq_lk_match``
``rpq_free_valid``,        replay queue,    room for a new park, and older
``rpq_free_idx``,          tag pipeline     entries of the S3 class that claim
``rpq_limit_room``,                         an MSHR or a buffer entry
``rpq_mshr_block``,
``rpq_wbb_block``
``rpq_cls_room``           replay queue,    one bit a class: the class holds
                           tag pipeline     fewer than four entries, from
                                            registers
``s3_park_mshr``,          tag pipeline,    the resources a limit park needs,
``s3_park_wbb``            replay queue     kept as the entry's claims
``rpq_offer``,             replay queue,    the oldest ready entry of each
``rpq_offer_slot``,        front end        class, registered
``rpq_offer_write``,
``rpq_entry_idx``
``rpq_grant_valid``,       front end,       the entry granted in this cycle
``rpq_grant_slot``         replay queue
``rpq_release``            replay queue,    a class whose returned requests
                           front end        may issue again
=========================  ===============  ===================================

RAMs
----

Every RAM sits behind ``atc_ram_1r1w`` or ``atc_ram_1rw``. Both have
registered read data. The 1R1W wrapper returns the old row when one address
is read and written in the same cycle, so every owner forwards its own
writes. For synthesis, arrays above 4,096 bits are tiled from the ASAP7 macros
below and smaller ones stay flops.

===================  =====================  ====  ==========  =========  ======================  ===========
RAM                  Owner                  Type  SET_W 10    SET_W 7    Macro                   Tiles
===================  =====================  ====  ==========  =========  ======================  ===========
Tags                 ``atc_tagpipe``        1R1W  1024 x 496  128 x 544  ``fakeregfile_128x64``  8 x 8, 1 x 9
Replacement state    ``atc_repl``           1R1W  1024 x 64   128 x 64   ``fakeregfile_128x64``  8 x 1, 1 x 1
Data, four banks     ``atc_data``           1RW   4096 x 576  512 x 576  ``fakeram7_2048x39``,   2 x 15,
                                                                         ``fakeram7_256x256``    2 x 3
Read reorder buffer  ``atc_resp``           1R1W  64 x 512    64 x 512   ``fakeregfile_64x64``   1 x 8
Write data buffer    ``atc_frontend``       1R1W  32 x 576    32 x 576   ``fakeregfile_32x46``   1 x 13
Write-back buffer    ``atc_wbb``            1R1W  16 x 576    16 x 576   ``fakeregfile_32x46``   1 x 13
Sampler history      ``atc_learn_sampler``  1R1W  512 x 344   512 x 344  ``fakeregfile_128x64``  4 x 6
Histograms (32)      ``atc_learn_hist``     1R1W  64 x 16     64 x 16    none, flops
===================  =====================  ====  ==========  =========  ======================  ===========

Tiles are given as rows x columns, for SET_W 10 and then SET_W 7 where they
differ. The sampler history has the same shape in both builds, so it also
takes 24 macros in the 128 KiB layout build.
