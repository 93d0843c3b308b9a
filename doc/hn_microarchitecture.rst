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
``atc_hn_intake``   holding buffer with registered READY, room bits, slice and
                    opcode checks, the request line into the data buffer
``atc_hn_tracker``  64 entries, the line match and per-line queues, issue
                    arbiter, parks and wake-ups, plans, slice access and
                    completion requests, CompAck, retire
``atc_hn_pipe``     init sweep, S1 to S3, filter and NRU RAMs, SECDED, same-set
                    forwarding, busy ways, BIB match, decision table
                    (``atc_hn_decide``), victim choice, snoop requests
``atc_hn_bib``      16 entries: line, class, snoop wait, dirty write, free
``atc_hn_snoop``    snoop queue and ``m_snp``, pending-response masks,
                    ``s_srsp`` checks, snoop data into the data buffer
``atc_hn_memif``    per-slot AR and AW requests issued by the slice's room,
                    ``m_axi``, R data into the data buffer
``atc_hn_cmp``      ``m_cmp`` with its line from the data buffer, ``s_ack``
``atc_hn_dbuf``     80 lines with byte strobes, three write and two read ports
``atc_hn_regs``     APB4 registers, error log, ``irq``
==================  ==============================================================

Unit boundaries
---------------

Every ``*_valid``/``*_ready`` pair is a handshake, and a transfer happens in
a cycle where both are high. A ``*_valid`` without a ready is a one-cycle
event that its receiver must take.

Intake to tracker
~~~~~~~~~~~~~~~~~

``alloc_ready`` is high while a tracker entry is free (from registered
state), and ``alloc_idx`` is then the free entry that an allocation in this
cycle takes. On ``alloc_valid && alloc_ready`` the entry is written with
``alloc_op``, ``alloc_src``, ``alloc_txn``, ``alloc_laddr`` and ``alloc_cls``,
and the intake writes the request's line into data buffer slot ``alloc_idx``
through its own port in the same cycle. ``alloc_err`` marks a request for
another slice or a caching-only opcode from a non-caching node: its entry is
never linked nor issued, and only completes with the error bit. The tracker
gives ``free_count`` (registered) for the room bits.

Tracker and filter pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``iss_*`` carries one head a cycle into S1. The tracker marks the entry in
flight at the handshake and expects exactly one S3 result for it.

In S2 the pipeline drives ``busy_set`` and the tracker answers ``busy_ways``
from registered state: the ways held by active entries of that set. The
pipeline adds the way that S3 makes busy in the same cycle.

``s3_valid`` with ``s3_idx`` gives the result, ``s3_out``:

* ``OUT_ACTIVE`` with ``s3_plan`` (fields in ``atc_hn_defs.vh``). A plan with
  ``PLAN_SNP`` set means the pipeline has sent this entry's snoop in the same
  cycle. ``PLAN_WAY_VALID`` and ``PLAN_WAY`` name the filter way the entry
  holds busy until it retires.
* ``OUT_PARK_BIB`` with ``s3_bib_idx``: wait for that BIB entry's free.
* ``OUT_PARK_SET``: every way of the set is busy. Wait for the retire of an
  entry that holds a way of the same set.
* ``OUT_PARK_FULL``: the BIB is full. Wait for any BIB free.

If a tracker retire or a BIB free happened between the issue handshake and
the S3 result, in either of those cycles included, a park result makes the
entry ready to issue again at once instead of parking it, so that no wake-up
is lost while the lookup was in flight.

Filter pipeline and BIB
~~~~~~~~~~~~~~~~~~~~~~~

In S2 the pipeline drives ``bq_laddr`` and the BIB answers ``bq_hit`` and
``bq_idx`` from registered state. ``bib_full`` is registered, and while it is
low ``bib_alloc_idx`` is the free entry an allocation takes. ``bib_alloc_valid``
in S3 writes ``bib_alloc_laddr`` and ``bib_alloc_cls`` into it, valid from the
next cycle, and in the same cycle the pipeline sends the entry's
SnpInvalidate with ID ``64 + bib_alloc_idx``. Because that entry is not valid
yet for the lookup behind it, S3 also compares its line with the previous
S3's victim line. ``bib_full`` counts an allocation of the previous cycle, so
two allocations in consecutive cycles never take one entry.

The BIB reports one free a cycle. An entry that has finished stays valid,
matching lookups and counting as taken, until its free is reported, so that
no parked request misses the wake-up when two entries finish together.

Snoops
~~~~~~

``snp_req_valid`` is an event from S3 with the ID, opcode, targets (never
empty), line and ``snp_req_unique``, which says the filter had the line
unique so that one dirty response is allowed. The snoop unit takes one a
cycle. When the last expected response of an ID is in, it raises
``snp_done_valid`` with ``snp_done_id`` and whether any response carried data
(``snp_done_data``) or dirty data (``snp_done_dirty``), at most one a cycle.
Response data is written into the data buffer slot of the ID before
``snp_done_valid``.

Slice accesses
~~~~~~~~~~~~~~

The tracker asks for reads (``ar_*``, tracker slots) and writes (``aw_*``),
the BIB for writes (``bib_aw_*``). The memory manager takes a request into its
per-slot table and presents it on ``m_axi`` when the class has room at the
slice. It reads the write's line and strobes from the data buffer.
``rd_done_*`` is the R handshake of a slot, with the line written into the
data buffer in the same cycle, and ``wr_done_*`` is the B handshake. Both are
broadcast with the 7-bit slot and an error flag for SLVERR or DECERR.

Completions
~~~~~~~~~~~

The tracker offers one completion at a time on ``cmp_*``. The handshake is
the send as far as the tracker is concerned, and the completion unit reads the
line from the data buffer and keeps ``m_cmp`` busy back to back. An ``s_ack``
handshake gives ``ack_valid`` and ``ack_idx``. The tracker checks that the
entry expects it.

Data buffer
~~~~~~~~~~~

Writes take effect in the next cycle and reads are registered (address in
one cycle, data in the next). The intake port writes every allocated slot,
with strobes chosen by opcode: the request's strobes for a WriteUnique, all
ones for a WriteBack and none for every other request, so that a read never
keeps the strobes of the slot's previous occupant. The snoop and memory ports merge: they write the bytes
whose strobe is clear, every byte in BIB slots, and then set every strobe.
A WriteUnique's snoop data therefore lands under the inverse of its strobes.

Tracker entry
-------------

An entry is free, or valid with its request fields, its queue links, its
state (waiting to issue, in flight, parked with a reason, active) and, when
active, its plan with progress flags.

Line queues
~~~~~~~~~~~

A new entry is compared with every valid, linked entry that is the tail of
its line and is not retiring in this cycle. On a match the old tail points
forward to the new entry and stops being the tail. Without a match the new
entry is the head. A retiring head makes its successor the head. Because the
link points forward from an entry that lives at least as long as the link
is needed, a reused index is never mistaken for the entry it replaced.

Retire
~~~~~~

An entry retires when its snoop responses, every slice access it made, its
completion and its CompAck (if expected) are in. At most one entry retires a
cycle. A completion with the error bit expects no CompAck.
