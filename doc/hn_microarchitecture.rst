Home node microarchitecture
===========================

The home node has the slice's clock and reset. A request is written into a
tracker entry as it leaves the holding buffer, and the intake links it behind
the youngest entry of its line, so each line has a queue in arrival order.
Only the head of a line's queue is issued into the three-stage filter
pipeline. Its third stage (S3) takes every decision: it writes the filter row,
moves an evicted filter entry to the back-invalidation buffer (BIB), sends the
snoop, and hands the entry its plan, or parks it. From then on the entry only
waits for events: snoop responses, the slice's R and B, the completion and
CompAck. The top level ``atc_hn`` only wires units together. Shared constants
are in ``rtl/atc_hn_defs.vh``.

A line address (``laddr``, 39 bits) is request address bits [47:9], as in the
slice. The filter set is ``laddr[SET_W-1:0]`` and the tag is the rest. The
slice address of a line is ``{laddr, slice_id, 6'b0}``.

Slots
-----

Tracker entries 0 to 63 and BIB entries 0 to 15 share one numbering of 80
slots: a tracker entry's slot is its index and BIB entry ``k`` is slot
``64 + k``. The slot is the snoop ID on ``m_snp``, the data buffer line and
the AXI ID towards the slice. Each slot has at most one snoop and one slice
access of each direction in flight, so none of these needs a queue of its own.

Units
-----

==================  ==============================================================
Module              Owns
==================  ==============================================================
``atc_hn_intake``   holding buffer with registered READY, tracker class quota,
                    room bits, slice and opcode checks, the request line into
                    the data buffer
``atc_hn_tracker``  64 entries, the line match and per-line queues, issue
                    arbiter (``atc_hn_issue``, with the age matrix), parks
                    and wake-ups, the reservation of the bounded waits
                    (``atc_hn_resv``), plans, slice access and completion
                    requests, CompAck, retire
``atc_hn_pipe``     init sweep, S1 to S3, filter and NRU RAMs, SECDED, same-set
                    forwarding, busy ways, BIB match, decision table
                    (``atc_hn_decide``), victim choice, snoop requests
``atc_hn_bib``      16 entries: line, class, snoop wait, dirty write, free
``atc_hn_snoop``    snoop queue and ``m_snp``, pending-response masks,
                    ``s_srsp`` checks, snoop data into the data buffer
``atc_hn_memif``    per-slot AR and AW requests issued by the slice's room,
                    ``m_axi``, R data into the data buffer
``atc_hn_cmp``      ``m_cmp`` with its line from the data buffer, hold stage,
                    ``s_ack``
``atc_hn_dbuf``     80 lines with byte strobes, three write and two read ports
``atc_hn_regs``     APB4 registers, error log, ``irq``, event counters,
                    ``FILTER_INJECT``, ``TRK_QUOTA`` and ``BIB_QUOTA``
==================  ==============================================================

Pipeline timing
---------------

The table follows one ReadShared that needs no snoop through an idle home
node, with every ready and room bit high. Cycle 0 is the ``s_req``
handshake.

=======  =================================================================
Cycle    Work
=======  =================================================================
0        Request taken. With the holding buffer empty and its class
         allowed an entry, it is allocated in the same cycle, its line
         written into the data buffer slot and its entry linked as the
         head of its line
Issue    The tracker offers the head on ``iss_*`` and the pipeline takes
         it (cycle 1)
S1       Filter and NRU RAM read address is the set (cycle 2)
S2       Rows out, merged with the rows S3 wrote in the last cycle, 16
         words corrected, tags compared. ``busy_set`` to the tracker and
         ``bq_laddr`` to the BIB (cycle 3)
S3       Decision table, victim, outcome, filter and NRU rows written,
         snoop request, ``s3_*`` result and plan to the tracker (cycle 4)
5        The entry asks for its read on ``ar_*`` and the memory manager
         takes it
6        ``m_axi_arvalid`` high, AR handshake
R        R handshake, line written into the data buffer, ``rd_done``
R+1      The entry offers its completion and the completion unit reads
         the line
R+2      ``m_cmp_valid`` with the line, ``m_cmp`` handshake
=======  =================================================================

The 8-cycle latency figure of the specification is therefore spent as 6
cycles from the request handshake to the AR handshake and 2 from the R
handshake to the ``m_cmp`` handshake. Every extra cycle in the holding
buffer, at the issue arbiter, behind another slot at the memory manager or
behind another completion adds to it one for one.

Unit boundaries
---------------

Every ``*_valid``/``*_ready`` pair is a handshake, and a transfer happens in
a cycle where both are high. A ``*_valid`` without a ready is a one-cycle
event that its receiver must take.

Intake to tracker
~~~~~~~~~~~~~~~~~

``alloc_ready`` is high while a tracker entry is free (from registered
state), and ``alloc_idx`` is then the free entry that an allocation in this
cycle takes. The intake raises ``alloc_valid`` only with ``alloc_ready``
high, so every ``alloc_valid`` is an allocation. The entry is written with
``alloc_op``, ``alloc_src``, ``alloc_txn``, ``alloc_laddr`` and ``alloc_cls``,
and the intake writes the request's line into data buffer slot ``alloc_idx``
through its own port in the same cycle. ``alloc_err`` marks a request for
another slice, the undefined opcode or a caching-only opcode from a
non-caching node: its entry is never linked nor issued, and only completes
with the error bit. The tracker also gives ``free_count`` (registered). The
intake keeps its own free count in its quota, which the intake checker holds
equal to ``free_count``.

Tracker and filter pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``iss_*`` carries one head a cycle into S1. ``iss_ready`` is low only until
the init sweep has finished. The tracker marks the entry in flight at the
handshake and expects exactly one S3 result for it, three cycles later.

In S2 the pipeline drives ``busy_set`` and the tracker answers ``busy_ways``
from registered state: the ways held by active entries of that set. The
pipeline adds the way that S3 makes busy in the same cycle.

``s3_valid`` with ``s3_idx`` gives the result, ``s3_out``:

* ``OUT_ACTIVE`` with ``s3_plan``. A plan with ``PLAN_SNP`` set means the
  pipeline has sent this entry's snoop in the same cycle.
* ``OUT_PARK_BIB`` with ``s3_bib_idx``: the line is in the BIB. Wait for that
  entry's free.
* ``OUT_PARK_SET``: an allocation found every way of the set busy, or
  another entry holds the reservation and its set is this lookup's. Wait for
  the retire of an entry that holds a way of the same set.
* ``OUT_PARK_FULL``: an allocation must evict a held line and the BIB is
  full, the request's class may not take a BIB entry (``bib_may_take``), or
  another entry holds the reservation. Wait for any BIB free.

The outcomes are checked in this order, so a line in the BIB parks whatever
its opcode. While ``resv_valid`` is high and ``resv_idx`` is not the
lookup's entry, the lookup is another entry's: it parks ``OUT_PARK_SET`` if
its set is ``resv_set``, whatever it needs, and ``OUT_PARK_FULL`` if it
needs a BIB entry. The holder's own lookups follow the ordinary rules. The
holder is judged at S3 from the registered ``resv_*``, so a lookup of the
holder issued before the reservation was given counts as the holder's.

Filter pipeline and BIB
~~~~~~~~~~~~~~~~~~~~~~~

In S2 the pipeline drives ``bq_laddr`` and the BIB answers ``bq_hit`` and
``bq_idx`` from registered state. ``bib_full`` is registered, and while it is
low ``bib_alloc_idx`` is the free entry an allocation takes. ``bib_alloc_valid``
in S3 writes ``bib_alloc_laddr`` and ``bib_alloc_cls`` into it, valid from the
next cycle, and in the same cycle the pipeline sends the entry's
SnpInvalidate with ID ``64 + bib_alloc_idx`` to every node of the victim's
presence vector. Because that entry is not valid yet for the lookup behind
it, S3 also compares its line with the previous S3's victim line. This
compare applies to every opcode, not only to allocations. ``bib_full``
counts an allocation of the previous cycle, so two allocations in
consecutive cycles never take one entry. ``bib_may_take`` and
``bib_free_count`` are registered the same way: they count the allocation
and the free of the previous cycle, so S3 judges every eviction against the
entries held at the end of the cycle before it, with no adder on its path.
An eviction takes an entry only when ``bib_full`` is low and its class's
``bib_may_take`` bit is set, and parks ``OUT_PARK_FULL`` otherwise.

Snoops
~~~~~~

``snp_req_valid`` is an event from S3 with the ID, opcode, targets (never
empty), line and ``snp_req_unique``, which says the filter had the line
unique so that one dirty response is allowed. An allocation is a miss, which
never snoops for its requester, so S3 sends at most one snoop a cycle: the
BIB's SnpInvalidate or the entry's own. The snoop unit takes one a cycle.
When the last expected response of an ID is in, it raises ``snp_done_valid``
with ``snp_done_id`` and whether any response carried data that was kept
(``snp_done_data``) or dirty data (``snp_done_dirty``), at most one a cycle.
Response data is written into the data buffer slot of the ID before
``snp_done_valid``.

Slice accesses
~~~~~~~~~~~~~~

The tracker asks for reads (``ar_*``, tracker slots) and writes (``aw_*``),
the BIB for writes (``bib_aw_*``). The memory manager takes every request at
once into its per-slot table. It reads the write's line and strobes from the
data buffer. ``rd_done_*`` is the R handshake of a slot, with the line
written into the data buffer in the same cycle, and ``wr_done_*`` is the B
handshake. Both are broadcast with the 7-bit slot and an error flag for
SLVERR or DECERR.

Completions
~~~~~~~~~~~

The tracker offers one completion at a time on ``cmp_*``. At the handshake
the completion unit reads the line from the data buffer, and it reports
``cmp_left_valid`` with the entry when the completion leaves on ``m_cmp``.
An ``s_ack`` handshake gives ``ack_valid`` and ``ack_idx``, and the tracker
checks that the entry expects it.

Quotas, reservations, counters and injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These signals join the units for the class quotas, the bounded waits, the
event counters and filter error injection.

=====================  ===========  ==========================================
Signal                 From, to     Meaning
=====================  ===========  ==========================================
``ret_valid``,         tracker,     an entry retires in this cycle (one a
``ret_idx``            intake       cycle), which releases its tracker quota
``cfg_trk_reserve``,   registers,   ``TRK_QUOTA`` fields, 7 bits a class
``cfg_trk_max``        intake
``cfg_bib_reserve``,   registers,   ``BIB_QUOTA`` fields, 5 bits a class
``cfg_bib_max``        BIB
``bib_may_take``       BIB, pipe    per class, registered: the class may
                                    take a BIB entry in this cycle
``bib_free_count``     BIB, pipe    free BIB entries in this cycle, counting
                                    the previous cycle's allocation (not
                                    used by the pipeline under the single
                                    reservation)
``resv_valid``,        tracker,     holder of the reservation and its set
``resv_idx``,          pipe
``resv_set``
``inj_single``,        registers,   ``FILTER_INJECT`` fields
``inj_double``,        pipe
``inj_way``
``inj_used``           pipe,        the injection was applied (clears
                       registers    ``SINGLE`` and ``DOUBLE``)
``ev_req_valid``,      intake,      ``s_req`` handshake and its opcode
``ev_req_op``          registers
``ev_hit``,            pipe,        a lookup ended active and found, or did
``ev_miss``            registers    not find, its line
``ev_dirty_rsp``       snoop unit,  a counted response carried dirty data
                       registers
``mem_err_*``,         memory       a slice read error and a slice write
``mem_wr_err_*``       manager,     error, each with its own record, so that
                       registers    both of one cycle are logged and counted,
                                    one cycle after the R or B
=====================  ===========  ==========================================

``SNOOP`` counts the ``m_snp`` handshake and ``BACK_INV`` counts
``bib_alloc_valid``, both wired at the top.

Intake
------

The intake reuses the slice's holding buffer ``atc_fe_hold`` and tracker
quota ``atc_fe_quota``. The buffer is ordered by the 39-bit line address
instead of the AXI ID (its ``ID_W`` parameter), and holds the opcode,
source, transaction ID, the error mark, the line and its strobes as data.
The quota has 64 entries and 7-bit fields, takes ``TRK_QUOTA`` on
``cfg_trk_reserve`` and ``cfg_trk_max``, charges each allocation to the
request's class, keeping the class of every entry by ``alloc_idx``, and
releases it on ``ret_valid`` with ``ret_idx``, so the entry is free to its
class from the cycle after the retire, as it is in the tracker.

Each cycle the quota answers, from flops, which classes may take an entry
in this cycle (``may_take``) and in the next (``may_take_next``), the latter
from this cycle's allocation and release. The buffer lets the older waiting
request enter when its class may, else the younger one when its class may
and its line differs from the older one's, else the request of this cycle's
handshake when its class may and no waiting request has its line. At most
one request enters a cycle, so a new request that finds a waiting one
leaving waits a cycle. Only lines are compared, yet a new request never
enters while an older one of its class waits: that one would enter first
unless its class may not take an entry, and one that waits behind its line
fills the buffer with the request it waits for, so that a new request is
taken only in a cycle in which another one enters. ``may_take`` is ANDed
with ``alloc_ready``, which only confirms it, because the quota's free count
equals the tracker's.

READY and the room bits are computed from the next state of the buffer and
``may_take_next``: READY when the buffer will have a free entry or one of its
waiting requests will leave, and ``s_req_room`` as ``may_take_next`` while the
buffer will be empty and zero otherwise. Both are ANDed with ``init_done``
and ``rst_n``. A request refused by the slice or opcode check enters like any
other and holds an entry of its class until its error completion retires.

A new quota is on ``cfg_trk_*`` from the cycle after the write's access
phase. The quota's class terms use it at once, and its pool term one cycle
later because the unused reserve sum is registered, so ``may_take`` and the
room bits follow the new quota from the third cycle after the access phase,
within the fourth that the specification gives.

Tracker
-------

Entry state
~~~~~~~~~~~

Each entry holds the request fields (opcode, source node, transaction ID,
line, class), the error mark from the intake, its queue link (``has_next``
and the next entry's index), and whether it is the head of its line. Its
lookup state is one of waiting to issue, in flight in the pipeline, parked
(with the reason and, for ``OUT_PARK_BIB``, the BIB entry) or active. An
active entry holds its plan and these progress flags:

==============  ==============================================================
Flag            Set while
==============  ==============================================================
``snp_pend``    the entry's snoop has responses outstanding
``snp_dirty``   a response carried dirty data (kept until retire)
``rd_need``     a slice read is due and not yet handed to the memory manager
``rd_out``      the slice read is in flight
``rd_err``      the slice read came back with an error
``wr_need``     a slice write is due and not yet handed over
``wr_out``      the slice write is in flight
``wr_err``      the B came back with an error
``cmp_sent``    the completion was handed to the completion unit
``cmp_out``     the completion is in the completion unit, not yet on
                ``m_cmp``
``ack_need``    CompAck is expected
==============  ==============================================================

Round-robin channels
~~~~~~~~~~~~~~~~~~~~

Four requests leave the entries through round-robin channels of their own:
AR, AW, completion and retire. Each picks the lowest requesting entry at or
above its pointer, else the lowest requesting entry, and in the cycle its
grant is taken it moves the pointer to the entry just above the one taken. A
grant offered and not taken is held on the same entry until it is taken, so
the fields on ``ar_*``, ``aw_*`` and ``cmp_*`` stay stable as a handshake
requires. The retire channel is always taken, so at most one entry retires a
cycle and a ready entry waits less than one round.

Issue arbiter
~~~~~~~~~~~~~

An entry may issue when it is valid, not refused, the head of its line and
waiting. The arbiter (``atc_hn_issue``) serves classes round-robin, starting
after the class it issued last, and within the chosen class it picks the
oldest entry. Age is kept in a matrix with one flop for every pair of
entries: bit ``j`` of row ``i`` is set when entry ``j`` was allocated before
entry ``i``, and an allocation clears the pair's view of the new entry. A
head offered and not taken is held until the pipeline takes it. The
reservation orders the waiting entries by the same matrix.

Line queues
~~~~~~~~~~~

A new entry is compared with every valid, linked entry that is the tail of
its line and is not retiring in this cycle. On a match the old tail points
forward to the new entry and stops being the tail. Without a match the new
entry is the head. A retiring head makes its successor the head. Because the
link points forward from an entry that lives at least as long as the link
is needed, a reused index is never mistaken for the entry it replaced.

Plans
~~~~~

S3 takes the plan fields from the decision table. The tracker executes them
as follows.

====================  ========================================================
Field                 Execution
====================  ========================================================
``PLAN_SNP``          ``snp_pend`` is set, and the completion, the read of
                      ``RD_NODATA`` and the writes of ``WR_SNOOP`` and
                      ``WR_DIRTY`` wait for the snoop's done
``PLAN_RD``           ``RD_NOW`` asks for the read at once. ``RD_NODATA``
                      asks for it after the done, and only when no response
                      carried data
``PLAN_WR``           ``WR_NOW`` asks for the write at once. ``WR_SNOOP``
                      asks for it after the done. ``WR_DIRTY`` asks for it
                      after the done, and only when a response carried dirty
                      data
``PLAN_CMP_OP``       Comp or CompData
``PLAN_GRANT``        state granted in the completion
``PLAN_M_IF_DIRTY``   grant M instead when ``snp_dirty`` is set
``PLAN_CMP_AFTER_B``  the completion waits for the write's B, and a write
                      error sets its error bit
``PLAN_ACK``          CompAck is expected after the completion
``PLAN_WAY_VALID``    the entry holds ``PLAN_WAY`` of its set busy until it
                      retires
====================  ========================================================

The decision table sets ``RD_NODATA``, ``WR_DIRTY`` and ``PLAN_M_IF_DIRTY``
only together with a snoop. A WriteUnique whose line has no other holder gets
no snoop and ``WR_NOW``, and one with holders gets ``WR_SNOOP``. Should a plan
still carry ``RD_NODATA`` or ``WR_SNOOP`` without ``PLAN_SNP``, the tracker
asks for the access at once. ``PLAN_WAY_VALID`` is set for every opcode
whenever the line keeps or takes a way after S3, that is on a hit that leaves
the entry valid and on every allocation. A transaction that removes the line
from the filter (a WriteUnique, the owner's WriteBack or Evict) holds no way.

The completion is offered once the snoop is done and the read is in, and,
with ``PLAN_CMP_AFTER_B``, once the write's B is in. Its fields follow these
rules, first match first:

* A refused request gets the error bit and state I, as CompData for the read
  opcodes and as Comp otherwise.
* A slice read error gives CompData with state I and the error bit.
* Otherwise the plan's opcode and grant apply, with M for ``PLAN_M_IF_DIRTY``
  and dirty data, and the error bit from a write error under
  ``PLAN_CMP_AFTER_B``.

A completion with the error bit expects no CompAck. For example, a ReadShared
that finds the line unique at another node gets ``PLAN_SNP``, SnpShared,
``RD_NODATA``, ``WR_DIRTY``, CompData S and ``PLAN_ACK``. If the owner
returns dirty data, the entry writes it to the slice and completes with that
line from the data buffer without waiting for the B. If the owner returns
nothing, the entry reads the slice first.

Parks and wake-ups
~~~~~~~~~~~~~~~~~~

A parked entry is made ready to issue again by the event its reason names:

* ``OUT_PARK_BIB``: the free of its BIB entry.
* ``OUT_PARK_SET``: the retire of an active entry with ``PLAN_WAY_VALID``
  in the same set.
* ``OUT_PARK_FULL``: any BIB free.

The wake-up events are single cycles, and one could fall while the entry's
lookup is still in the pipeline. The tracker therefore notes every retire
and every BIB free from the issue cycle to the S3 result, both included. If
any came, a park result makes the entry ready to issue again at once instead
of parking it. It does not matter whether the event would have woken this
entry, because a lookup repeated in vain only costs a pipeline slot. While
the reservation is held, the waits for a resource follow its rules below,
and the tracker keeps a second note for them.

Reservation
~~~~~~~~~~~

``atc_hn_resv`` keeps, for every entry, whether it waits for a resource:
set by an S3 result ``OUT_PARK_SET`` or ``OUT_PARK_FULL`` (the parks that
the reservation causes included), cleared by ``OUT_ACTIVE`` or
``OUT_PARK_BIB``, and kept while a repeated lookup is in the pipeline. It
also holds the reservation: a holder flag, the holder's entry as a one-hot
vector and as ``resv_idx``, and its set ``resv_set``, all registered.

* Release. An S3 result of the holder that ends its wait (active, or parked
  on its line's BIB entry, when its line was evicted while it waited)
  clears the holder flag at the end of that cycle, ``R``. The holder then
  waits for that BIB entry like any ``OUT_PARK_BIB`` entry.
* Assignment. In a cycle with no holder, the waits after that cycle's S3
  result are the candidates, and the one with no older candidate in the age
  matrix is the holder from the next cycle on. A release in cycle ``R``
  therefore leaves cycle ``R + 1`` without a holder, and the next holder
  holds from ``R + 2``: one cycle in which S3 holds back nothing, as the
  specification states. An entry that starts to wait while none holds the
  reservation holds it from the next cycle if it is the oldest. The path
  from ``s3_out`` through the age compare ends in the holder registers.
* Wake-ups. While the reservation is held, a retire or BIB free wakes a
  parked ``OUT_PARK_SET`` or ``OUT_PARK_FULL`` entry only if it is the
  holder. ``OUT_PARK_BIB`` entries do not wait for a resource and are woken
  by their BIB entry as before. The release wakes every parked waiting
  entry, and the new holder is woken in the cycle of its assignment.
* In-flight note. Besides the note of any retire or BIB free, which decides
  for an ``OUT_PARK_BIB`` result, each lookup notes the events that would
  have woken it as a waiting entry: a retire or BIB free while no other
  entry holds the reservation, a release, and its own assignment. An
  ``OUT_PARK_SET`` or ``OUT_PARK_FULL`` result is repeated at once if one
  came, so the holder's lookup that was in the pipeline at its assignment
  is repeated if it parks.

No waiting entry is stranded. A parked waiting entry with no holder present
is given the reservation, or an older one is, in the next cycle. Once an
entry holds it, every other parked waiting entry is woken by the release,
and the holder is woken by the events its park names, which come because
only the holder may take a BIB entry or a way of its set: the BIB entries
and the transactions of its set finish by themselves. Its lookup issued
after a retire of a way holder of its set allocates (or parks for the BIB),
and its lookup whose S3 comes after a BIB free that leaves its class able
to take an entry takes one, because ``bib_may_take`` only rises while no
other entry allocates and the quota is unchanged.

The tracker checker checks the reservation against its own record of the
waits: one holder, a waiting entry, no older waiting entry when it is
given, given in the cycle after one without a holder whenever entries wait,
kept until its own lookup ends the wait, one free cycle after the release,
the wake-up rules, and the way bound (no lookup of the holder issued after
a way of its set became free parks ``OUT_PARK_SET``, so at most two of its
lookups end after the retire before it allocates). The pipeline checker
checks the S3 rules, and ``atc_hn_resv_chk``, bound to the top, the BIB
bound: at most two of the holder's lookups end after a BIB free that leaves
its class able to take an entry before one takes it, unless the quota
changes. Only the top level sees the frees, the holder's lookups and
``bib_may_take`` together.

Retire
~~~~~~

An entry retires when its snoop responses and every slice access it made are
in, its completion has left on ``m_cmp`` and its CompAck (if expected) has
arrived. A refused entry waits only for its completion. The completion
counts as sent when it leaves on ``m_cmp``, not at the handshake with the
completion unit. The next request of the line is issued only after the
retire, so it never overtakes a line still on its way to a node, and the
home ID is not reused while a completion that carries it waits at
``m_cmp``.

BIB
---

A BIB entry holds a filter entry that S3 evicted, from the cycle after the
allocation until its SnpInvalidate has every response and, when one carried
dirty data, the slice has acknowledged the write of that data. Its state
moves from waiting for the snoop to the write offer, to waiting for the B,
to done. A clean line in a response needs no write, because the slice
already has it. A write error is logged by the memory manager, and the entry
is freed as on a good B.

The write offer on ``bib_aw_*`` and the free are each chosen round-robin. An
offer that is not taken stays on its entry until it is taken. The BIB reports
one free a cycle. An entry that has finished stays valid, matching lookups
and counting as taken, until its free is reported, so that no parked request
misses the wake-up when two entries finish together.

Class quota
~~~~~~~~~~~

Each entry is charged to the class of the request that evicted its line,
from the cycle after the allocation until the cycle after its free. The
class counts and the answer are the slice's quota block ``atc_fe_quota``
with 16 entries and 5-bit fields: ``may_take[c]`` is registered, computed
from the counts, ``cfg_bib_reserve`` and ``cfg_bib_max`` of the cycle before
with that cycle's allocation and free already counted, and it holds when
class ``c`` has fewer than MAX entries, either fewer than RESERVE or more
free entries than the unused reserves of all classes, and at least one entry
is free. The last term matters only after a quota change: a reserve raised
while the entries are held can leave a class under its reserve with none
free. The reserve sum is kept in a register of its own, so a new RESERVE
acts on the pool one cycle after it acts on the class: S3 sees a change of
the fields fully from the second cycle after it. ``free_count`` is a 5-bit counter of the
free entries with the same timing. ``cfg_bib_reserve`` and ``cfg_bib_max``
are the ``BIB_QUOTA`` fields, 5 bits a class.

Filter pipeline
---------------

After reset an init sweep writes every filter and NRU row invalid, one set a
cycle, and no lookup is taken until it ends. A filter way holds valid,
unique, the 16-bit presence vector and the tag in the low bits of one 64-bit
word with its own SECDED code. S2 corrects each word. A corrected row is
written back in S3 and counted (``ECC_CORR``), and an uncorrectable word
reads as an invalid way, is logged as ``ERR_FILTER_UNCORR`` with the set and
the lowest bad way, and is cleared by the write-back of the row.

S3 writes its rows into registers as well as into the RAMs, and those
replace the RAM rows of a lookup one or two behind on the same set, so
back-to-back lookups see each other. For the lookup right behind, S3 patches
only the way that the lookup ahead changed, because the rest was written
back as corrected.

Error injection
~~~~~~~~~~~~~~~

While ``inj_single`` or ``inj_double`` is high, the next S3 that writes its
filter row (a changed entry or a write-back of a corrected or uncorrectable
row; the init sweep never) flips data bit 0 of way ``inj_way``'s codeword
after encoding, and bit 1 as well for ``inj_double``, which wins. A flipped
data bit of the Hsiao code is a single error, which the next read corrects,
and two are an even-weight syndrome, which it reports as uncorrectable.
``inj_used`` is high in the cycle of that write. The registers must clear
both fields at that clock edge (the specification clears them in the cycle
they are used), so the pipeline sees them low from the next cycle on and
injects once.

The forwarded copies of the row are clean, so S3 registers with them that
its write injected an error, whether double, and the way. The next lookup
of the set finds the error whichever way it gets the row:

* right behind (S3 one cycle later): its errors come from the injected flag
  in place of its own S2 errors, as for any row the lookup ahead wrote, and a
  double error reads the way as invalid and without a hit;
* two behind (S2 while the write is forwarded): the forwarded row replaces
  the RAM row, and its errors come from the flag; for a double error the
  way is already invalid in the forwarded row, cleared as it was registered
  (the armed fields select it, since a row written while injection is armed
  always takes it), so the S2 row path is unchanged;
* later: the RAM holds the flipped word and the decoder finds it.

That lookup counts the correctable error in ``ECC_CORR`` or logs the way as
``ERR_FILTER_UNCORR``, and writes the row back clean, so the lookups behind
it find no error. The same holds for every other forwarded row, so no
lookup sees an error that an earlier lookup of the set has already written
back.

Lookup events
~~~~~~~~~~~~~

``ev_hit`` or ``ev_miss`` is high for each S3 that ends ``OUT_ACTIVE``:
``ev_hit`` when the line was in a valid way (a way read uncorrectable is
invalid), ``ev_miss`` otherwise. A lookup that parks raises neither, so each
request that is not refused counts once, at the lookup that makes it
active.

The victim of an allocation is the lowest invalid way, else the lowest valid
way that is neither busy nor marked in the NRU row, else the lowest way that
is not busy. An invalid way is taken even when busy, because no transaction
can hold a line in it. A victim with presence bits goes to the BIB. The NRU
bit of a way is set when a ReadShared, ReadUnique or Upgrade hits or
allocates it, and when that sets all 16 bits, only that way's bit is kept.

Snoop unit
----------

Snoop requests from S3 land in a per-ID table, which holds the opcode, line,
targets, the unique flag and the mask of responses still expected. Their IDs
wait in an 80-deep FIFO for ``m_snp``, one message a cycle. A request that
finds the FIFO empty and the output free goes out in the next cycle.

``s_srsp_ready`` is high from the end of the init sweep. A response is
registered on entry and checked against the mask of its ID:

==========================  ==================================================
Check                       Action
==========================  ==================================================
ID past slot 79, or its     ``ERR_SRSP_UNEXPECTED``. The response is dropped
node not in the mask        and the mask is left alone
Dirty data for a snoop      ``ERR_SRSP_DIRTY_SHARED``. The response counts and
that was not unique         its line is discarded
A second dirty response     ``ERR_SRSP_DIRTY_TWICE``. The response counts and
                            its line is discarded
==========================  ==================================================

A response that counts clears its node's bit. Clean data after a dirty line
of the same snoop is not written, so the dirty line survives in a BIB slot,
which takes every byte. When the mask empties, the done is registered and
raised in the next cycle, together with the data and dirty flags. A response
that counts and carries ``s_srsp_data_valid`` with ``s_srsp_dirty`` raises
``ev_dirty_rsp`` in the cycle it is counted, the cycle after its handshake,
also when it is logged as ``ERR_SRSP_DIRTY_SHARED`` or
``ERR_SRSP_DIRTY_TWICE`` and its line is discarded. A dropped response
raises none.

Memory manager
--------------

The manager keeps a table per slot: line, class, a read waiting or out (tracker
slots only) and a write waiting or out (all 80 slots). From the end of the
init sweep requests are always taken, because a slot has at most one read and
one write, and ``m_axi_rready`` and ``m_axi_bready`` are high. Each cycle one
AR and one AW are chosen round-robin among the waiting slots whose class has
its room bit set (``m_axi_arroom``, ``m_axi_awroom``). Each picks the lowest
such slot at or above its pointer, else the lowest such slot, and moves the
pointer to the slot just above the one it picked, even if that request is
put back later. A request that arrives while no waiting slot has its room
bit set, with its own bit set and its output free, is chosen at once and
goes out in the next cycle. It leaves the pointer alone. When a tracker
write and a BIB write both arrive that way in one cycle, they take turns.

A chosen request sits in the output register, and it is presented in the next
cycle only if its class's room bit is still high then. Otherwise it waits
again from the next cycle on and the output is free again in that cycle, so a
class whose room falls never holds the port. The port is idle in that cycle,
and a request chosen in it is presented in the next on the same condition.
Once presented, a request stays on the port until its handshake whatever the
room bit does. This puts a multiplexer on the registered class and one gate
between the room inputs and ARVALID and AWVALID.

Every access is one 64-byte beat (length 0, size 6, INCR, cache 0b0011) with
the class on the user bits and ``{0, slot}`` as ID. W follows AW order
through a queue of four slots. The line and strobes are read from the data
buffer when the AW is first presented, not when it is accepted, so the slice
may take AW and W in either order. A write that is put back has read nothing,
and its W cannot go ahead of another write's. A write is chosen only while
the queue has room for it after the AW first presented in that cycle. The W
output has a hold stage like the completion unit's, and a W beat is presented
one cycle after its AW at the earliest. R data goes straight into the data
buffer. Each R and each B with SLVERR or DECERR gives a one-cycle event with
its record (code, the slot as ID, the slot's line), registered in the cycle
after its handshake: read errors on ``err_*`` and write errors on
``wr_err_*``, so that a read error and a write error of one cycle are both
reported and none is dropped, however many cycles in a row both fail. The
manager is not idle while either event is out.

The slot table's line and class are read at a slot index that is in range by
construction: bit 6 selects the BIB slots 64 to 79 by the low four bits, and
otherwise the low six bits select a tracker slot, so no read can pass slot 79.
The snoop unit and the data buffer read their 80-entry tables the same way.

Completion unit
---------------

A completion taken from the tracker reads its line from the data buffer in
the same cycle and is presented on ``m_cmp`` in the next, with the line
straight from the buffer's read register. When ``m_cmp`` stalls while a new
completion is taken, the stalled one and its line are copied into a hold
stage first, so the buffer register can take the next read. A new completion
is taken only while the hold stage is empty. This keeps one completion a
cycle without ever dropping one. CompAck is passed on registered.

Data buffer
-----------

The buffer holds one line with byte strobes per slot in flops, because the
RAM macros have no byte enables. Writes take effect in the next cycle and
reads are registered (address in one cycle, data in the next), with the old
contents on a write to the same slot. The completion port reads tracker slots
only, and the memory manager's port reads at an index in range by
construction, as the manager's own table does. The intake port writes every allocated
slot, with strobes chosen by opcode: the request's strobes for a WriteUnique,
all ones for a WriteBack and none for every other request, so that a read
never keeps the strobes of the slot's previous occupant. The snoop and
memory ports merge: they write the bytes whose strobe is clear, every byte in
BIB slots, and then set every strobe. A WriteUnique's snoop data therefore
lands under the inverse of its strobes. When the snoop and memory ports write
one slot in the same cycle, the snoop line wins, because it is the copy a
cache held.

Registers
---------

As in the slice, every APB access is decoded in its setup phase and the read
data and PSLVERR are registered, so the access phase completes without wait
states. Six error ports report errors: intake, tracker (CompAck), snoop
unit, the memory manager's read errors (``mem_err_*``) and write errors
(``mem_wr_err_*``), and filter pipeline, in that order. Every error of a
cycle is counted in ``ERR_COUNT``, and the first by that order is logged
while the log is empty. An event in the cycle of a clearing write still
counts, stays set or is logged. ``STATUS.IDLE`` is the AND of the idle
outputs of the tracker, BIB, snoop unit and memory manager.

``ECC_UNCORR`` counts the cycles of the pipeline's error port, which reports
only ``ERR_FILTER_UNCORR``, once a lookup. The event counters ``REQ[0..7]``,
``FILTER_HIT``, ``FILTER_MISS``, ``SNOOP``, ``BACK_INV`` and ``DIRTY_RSP``
are in ``atc_hn_regs_counters``, indexed by address bits [5:2] of their page
(0x080 to 0x0B0). Each adds its event, one a cycle, to its value, or to zero
in the cycle of a write to it, and saturates. ``REQ[k]`` counts
``ev_req_valid`` with ``ev_req_op`` k, the ``s_req`` handshake.

``FILTER_INJECT`` drives ``inj_single``, ``inj_double`` and ``inj_way`` from
its flops. ``inj_used`` clears SINGLE and DOUBLE, and a write in the same
cycle replaces all three fields instead.

``TRK_QUOTA`` and ``BIB_QUOTA`` are two instances of the slice's
``atc_regs_quota`` (7-bit fields, MAX at most 64 and reserves summing to at
most 63; 5-bit fields, 16 and 15). The refusal is decided in the setup phase
from the write data and a registered sum of the reserves, and a write that is
taken changes the ``cfg_*`` outputs from the next cycle.
