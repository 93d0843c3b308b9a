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
                   byte masks, fill requests, install requests, waiter counts
``atc_data``       four data banks with SECDED, stages D1 to D4, data write
                   queue, write-back buffer writes
``atc_wbb``        write-back buffer (16), its CAM, downstream write requests
``atc_memif``      downstream AR/R/AW/W/B
``atc_resp``       per-entry response state, read reorder buffer, copy engine,
                   R and B schedulers
``atc_regs``       APB4 register file, counters, error log, init and state
                   sweeps
``atc_maint``      maintenance commands: one lookup per line, retries of
                   lines that wait, the done rule
``atc_replay``     replay queue (8): parked requests, their reasons and
                   wake-ups, per-line order, the limit part of four entries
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
         compared, MSHR and write-back buffer CAMs searched,
         write data buffer read address presented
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
and release only select among those results. Entry classes are kept in the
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
                       ``KIND_RETURN``: nothing changed; the front end puts the
                       request back at the head of its class and holds the class.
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
=====================  =========================================================

A request returns (``KIND_RETURN``) when it needs an MSHR and its class may
not allocate one (``mshr_free_valid`` low or ``mshr_alloc_ok[cls]`` low),
when its line matches a write-back buffer entry, when a dirty victim or a
bypassed write needs a write-back buffer entry and none is free for its class,
or when a write misses on a line held by a bypass MSHR.

Hazard rules
------------

* The MSHR CAM and pending masks read in S2 miss the effect of the operation
  in S3 in the same cycle. S3 corrects them: an allocation by the previous
  operation adds its line and way, an install by it removes its line.
* Tag and state rows are forwarded into S2 from the row written in the
  previous cycle, and S3 corrects for the row written by the operation one
  ahead, so back-to-back operations on one set see each other.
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
* Installs are never held by a class hold. Maintenance and init requests come
  from ``maint_req_*``. During the init sweep nothing else is issued.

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

``hold_release`` pulses when any MSHR or write-back buffer entry frees. A held
class retries its returned requests after it.

Lookups
~~~~~~~

``s2_lk_laddr`` is the S2 line. The MSHR file answers combinationally with
``mshr_lk_hit``/``mshr_lk_idx``/``mshr_lk_bypass`` and ``mshr_lk_pend``, the
reserved ways of that set. ``inst_lk_idx`` (S1, from ``iss_idx``) returns the
install's line, way and bypass flag. ``mshr_free_valid``/``mshr_free_idx``
name an entry that an allocation may take in this cycle, and
``mshr_alloc_ok[c]`` says whether class ``c`` may allocate under its quota.
The write-back buffer answers ``wbb_lk_hit``/``wbb_lk_idx`` (newest entry of
the line)/``wbb_lk_full``, and offers ``wbb_free_valid``/``wbb_free_idx``
with ``wbb_alloc_ok[c]`` under the class cap.

Fill and write-back
~~~~~~~~~~~~~~~~~~~

The MSHR file asks for fills on ``fill_req_*`` (valid/ready). The memory
manager returns beats on ``fill_*`` with the MSHR index, the beat number and
the response, in any order between MSHRs. Fill beats never overwrite bytes
that a write merged. The write-back buffer asks for downstream writes on
``wb_req_*``; the memory manager reads its beats on ``wb_rd_*`` (data one
cycle after the request) and reports each B on ``wb_done_*``. A bypassed
write's B is passed on as ``wbb_bdone_*``.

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
``s2_tag_hit``             tag pipeline,    the S2 line hit a valid way (after
                           buffer           forwarding); only a miss that
                                            matches a buffer entry holds it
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
=========================  ===============  ===================================
