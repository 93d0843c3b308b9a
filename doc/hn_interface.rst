Home node interface specification
=================================

The home node is the point of coherence for the lines of one slice. One home
node sits in front of every slice and serves the lines whose address bits
[8:6] equal its ``slice_id`` strap, so the interconnect sends a request to the
home node of a slice exactly as it would send it to the slice. Nodes 0 to 15
are caching nodes (the cores) with MESI caches, and nodes 16 to 31 are
non-caching nodes (DMA, display, accelerators) that only read and write whole
lines. The home node keeps an inclusive snoop filter of the lines that the
caching nodes hold, snoops the nodes that need it, and reads and writes the
slice through an AXI4 manager port of the same form that any requester of the
slice uses. It works in front of any AXI4 memory as well.

The filter has ``2**SET_W`` sets of 16 ways. A tracker of 64 entries holds the
requests in flight, and a back-invalidation buffer (BIB) of 16 entries holds
filter entries that were evicted while their holders are being invalidated.
The filter is looked up once a cycle. This document is what verification
works from. It states what is seen at the ports and registers, and the
outcome wherever requests meet on one line, one filter set or one resource.
The home node runs on the slice's clock (about 360 MHz).

Parameters
----------

=========  =========  ========================================================
Name       Default    Meaning
=========  =========  ========================================================
``SET_W``  10         log2 of the filter set count, 1 to 10. 10 gives the full
                      size (1024 sets) and 7 the layout build (128 sets).
                      Tests use 1 or 2 so that the filter fills quickly.
=========  =========  ========================================================

Ways (16), tracker entries (64), BIB entries (16), caching nodes (16),
non-caching nodes (16) and classes (16) are fixed.

Addresses
---------

==============  ================  ============================================
Bits            Field             Use
==============  ================  ============================================
[5:0]           line offset       ignored, every message carries a whole line
[8:6]           slice             must equal ``slice_id``
[SET_W+8:9]     set               selects the filter set
[47:SET_W+9]    tag               stored in the filter entry
==============  ================  ============================================

The line address ``laddr`` is bits [47:9], so the set is
``laddr[SET_W-1:0]`` and the tag is ``laddr[38:SET_W]``. Every address that
the home node sends, on a snoop or to the slice, is ``{laddr, slice_id,
6'b0}``. Byte ``i`` of a line travels on data bits [8i+7:8i] in every
message, and strobe bit ``i`` belongs to byte ``i``.

Ports
-----

All signals are synchronous to ``clk``. Every channel is a valid/ready
handshake that carries one message, and a transfer happens in a cycle in
which both are high. As in AXI, a sender keeps valid and the message stable
until the transfer, and the home node does the same on its own outputs.

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``clk``                   in     Clock
``rst_n``                 in     Synchronous reset, active low
``slice_id[2:0]``         in     Static strap, the value of address bits [8:6]
                                 that this home node serves
``irq``                   out    Level interrupt, ``IRQ_STATUS & IRQ_MASK``
                                 non-zero. A gate of registers and ``rst_n``
                                 that can glitch between edges, so sample it
                                 with ``clk``.
========================  =====  =============================================

Request channel
~~~~~~~~~~~~~~~

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``s_req_valid``           in     Request valid
``s_req_ready``           out    Ready for a request. A register, never a
                                 function of the request presented in the same
                                 cycle.
``s_req_opcode[2:0]``     in     Request opcode
``s_req_src[4:0]``        in     Requesting node, 0 to 31
``s_req_txn_id[7:0]``     in     Transaction ID, returned on the completion
``s_req_addr[47:0]``      in     Address of the line
``s_req_cls[3:0]``        in     Class, used as AxUSER of the slice accesses
``s_req_data[511:0]``     in     Line of a WriteUnique or WriteBack, ignored
                                 otherwise
``s_req_strb[63:0]``      in     Byte strobes of a WriteUnique, ignored
                                 otherwise
``s_req_room[15:0]``      out    Per-class room, a register (see Acceptance
                                 and room)
========================  =====  =============================================

Snoops
~~~~~~

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``m_snp_valid``           out    Snoop valid
``m_snp_ready``           in     Snoop taken by the interconnect
``m_snp_opcode[1:0]``     out    Snoop opcode
``m_snp_targets[15:0]``   out    Caching nodes to snoop, one bit each, never
                                 zero. The interconnect sends the snoop to
                                 each of them.
``m_snp_addr[47:0]``      out    ``{laddr, slice_id, 6'b0}``
``m_snp_id[6:0]``         out    Snoop ID, 0 to 79 (see Slots)
========================  =====  =============================================

Snoop responses
~~~~~~~~~~~~~~~

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``s_srsp_valid``          in     Response valid
``s_srsp_ready``          out    High whenever the home node is out of reset
                                 and initialized
``s_srsp_src[3:0]``       in     Responding caching node
``s_srsp_id[6:0]``        in     Snoop ID of the snoop answered
``s_srsp_state[1:0]``     in     State the node kept
``s_srsp_data_valid``     in     The response carries the line
``s_srsp_dirty``          in     The line is newer than the slice's copy (with
                                 ``s_srsp_data_valid``)
``s_srsp_data[511:0]``    in     The line
========================  =====  =============================================

Completions and CompAck
~~~~~~~~~~~~~~~~~~~~~~~

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``m_cmp_valid``           out    Completion valid
``m_cmp_ready``           in     Completion taken by the interconnect
``m_cmp_node[4:0]``       out    Requesting node
``m_cmp_txn_id[7:0]``     out    The request's transaction ID
``m_cmp_opcode``          out    Comp or CompData
``m_cmp_state[1:0]``      out    State granted
``m_cmp_error``           out    The request failed
``m_cmp_home_id[5:0]``    out    Tracker entry of the transaction, 0 to 63
``m_cmp_data[511:0]``     out    The line of a CompData without error,
                                 undefined otherwise
``s_ack_valid``           in     CompAck valid
``s_ack_ready``           out    High whenever the home node is out of reset
                                 and initialized
``s_ack_home_id[5:0]``    in     ``m_cmp_home_id`` of the completion
                                 acknowledged
========================  =====  =============================================

Manager and room
~~~~~~~~~~~~~~~~

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``m_axi_ar*``             out    AR channel: ``arvalid``, ``arready`` (in),
                                 ``arid[7:0]``, ``araddr[47:0]``,
                                 ``arlen[7:0]``, ``arsize[2:0]``,
                                 ``arburst[1:0]``, ``arlock``,
                                 ``arcache[3:0]``, ``arprot[2:0]``,
                                 ``arqos[3:0]``, ``aruser[3:0]`` (the class)
``m_axi_r*``              in     R channel: ``rvalid``, ``rready`` (out),
                                 ``rid[7:0]``, ``rdata[511:0]``,
                                 ``rresp[1:0]``, ``rlast``
``m_axi_aw*``             out    AW channel, the same signals as AR
``m_axi_w*``              out    W channel: ``wvalid``, ``wready`` (in),
                                 ``wdata[511:0]``, ``wstrb[63:0]``, ``wlast``.
                                 There is no WID.
``m_axi_b*``              in     B channel: ``bvalid``, ``bready`` (out),
                                 ``bid[7:0]``, ``bresp[1:0]``
``m_axi_arroom[15:0]``    in     Per-class room for reads at the slice. Tie
                                 high for a memory without room outputs.
``m_axi_awroom[15:0]``    in     The same for writes
========================  =====  =============================================

Configuration
~~~~~~~~~~~~~

========================  =====  =============================================
Port                      Dir    Description
========================  =====  =============================================
``s_apb_p*``              in     APB4 completer: ``psel``, ``penable``,
                                 ``pwrite``, ``paddr[11:0]``,
                                 ``pwdata[31:0]``, ``pstrb[3:0]``,
                                 ``pprot[2:0]`` (ignored)
``s_apb_p*``              out    ``pready``, ``prdata[31:0]``, ``pslverr``
========================  =====  =============================================

Reset and initialization
------------------------

``rst_n`` resets the whole home node, and there is no other reset domain.
While it is low, every ready output (``s_req_ready``, ``s_srsp_ready``,
``s_ack_ready``, ``m_axi_rready``, ``m_axi_bready``, PREADY) is low, as are
``s_req_room`` and ``irq``. Every valid output (``m_snp_valid``,
``m_cmp_valid``, ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``) is
low from the first rising edge of ``clk`` with ``rst_n`` low.

After ``rst_n`` rises the home node sweeps every filter set to invalid, with
every NRU bit clear, one set a cycle. The sweep ends within ``2**SET_W + 16``
cycles of the first cycle with ``rst_n`` high, and then ``STATUS.READY`` is
set. Until then the request, snoop, snoop response, completion, CompAck and
manager ports take no transfer: their ready and valid outputs stay low. The
APB port is served from the first cycle after reset, during the sweep as
well, so that software can poll ``STATUS.READY``.

A reset abandons every transaction and all coherence state, and the filter
starts empty. The requesters and the slice must therefore be reset together
with the home node, and the caching nodes must start with empty caches.

Slots
-----

Tracker entries 0 to 63 and BIB entries 0 to 15 share one numbering of 80
slots. A tracker entry's slot is its index, and BIB entry ``k`` is slot
``64 + k``. The slot is the snoop ID on ``m_snp`` and the AXI ID of every
slice access. ``m_cmp_home_id`` is always a tracker entry. Which free tracker
entry a request takes, and which free BIB entry an eviction takes, is free.
A slot has at most one snoop and one slice access outstanding at a time.

Messages
--------

Requests
~~~~~~~~

+------+-------------+---------+--------------------+---------------+---------+
| Code | Request     | From    | Use                | Completion    | CompAck |
+======+=============+=========+====================+===============+=========+
| 0    | ReadShared  | caching | load miss          | CompData, S   | yes     |
|      |             |         |                    | or E          |         |
+------+-------------+---------+--------------------+---------------+---------+
| 1    | ReadUnique  | caching | store miss, the    | CompData, E   | yes     |
|      |             |         | requester holds    | or M          |         |
|      |             |         | nothing            |               |         |
+------+-------------+---------+--------------------+---------------+---------+
| 2    | Upgrade     | caching | store to a line    | Comp E, or    | yes     |
|      |             |         | held in S          | CompData E or |         |
|      |             |         |                    | M if the line |         |
|      |             |         |                    | was lost      |         |
|      |             |         |                    | meanwhile     |         |
+------+-------------+---------+--------------------+---------------+---------+
| 3    | ReadOnce    | any     | read of a line     | CompData I    | no      |
|      |             |         | that the requester |               |         |
|      |             |         | does not keep      |               |         |
+------+-------------+---------+--------------------+---------------+---------+
| 4    | WriteUnique | any     | write under byte   | Comp I        | no      |
|      |             |         | strobes of a line  |               |         |
|      |             |         | the requester does |               |         |
|      |             |         | not hold           |               |         |
+------+-------------+---------+--------------------+---------------+---------+
| 5    | WriteBack   | caching | eviction of an M   | Comp I        | no      |
|      |             |         | line, carries the  |               |         |
|      |             |         | line               |               |         |
+------+-------------+---------+--------------------+---------------+---------+
| 6    | Evict       | caching | eviction of a      | Comp I        | no      |
|      |             |         | clean line         |               |         |
+------+-------------+---------+--------------------+---------------+---------+
| 7    | undefined   |         |                    | Comp I with   | no      |
|      |             |         |                    | the error bit |         |
+------+-------------+---------+--------------------+---------------+---------+

A WriteUnique writes the bytes whose strobe is set. A WriteBack carries the
whole line, and its strobes are ignored. The transaction ID is returned
unchanged on the completion and never interpreted, so the home node orders
nothing by it.

Acceptance and room
~~~~~~~~~~~~~~~~~~~

``s_req_ready`` is a register, high while the two-entry holding buffer in
front of the tracker has a free entry, so it never depends on the request
presented in the same cycle. An accepted request enters a tracker entry in
the cycle of its handshake when its class may take one and no older request
of the same class or the same line waits in the holding buffer, so the
buffer adds no latency. Otherwise it waits in the holding buffer. Each cycle
the oldest waiting request whose class may take an entry enters one. A
waiting request may pass an older one of another class unless both are for
the same line (equal address bits [47:9]), so requests of one line always
enter the tracker, and are therefore looked up, in arrival order. At most one
request enters a cycle, and a waiting request that may take an entry goes
before the request of the same cycle's handshake.

Class ``c`` may take a tracker entry while it holds fewer than
``TRK_QUOTA[c].MAX`` entries and either fewer than ``TRK_QUOTA[c].RESERVE``
or there are more free entries than the unused reserves of all classes
together (a class's unused reserve is its RESERVE minus the entries it holds,
or zero). A request holds its entry from the cycle it enters until the cycle
after its retire, and a request refused with an error completion holds one
too. These are the slice's tracker quota rules, so every class can always
take its reserve.

``s_req_room[c]`` is high in a cycle only when a request of class ``c``
presented in that cycle, with ``s_req_ready`` high, would enter a tracker
entry in that cycle. It is a register, computed from the entries held at the
end of the previous cycle. It is low when class ``c`` may not take an entry,
and also while any request waits in the holding buffer, because whether a
new request may pass a waiting one depends on its line. With the buffer
empty the bit is exact: high when class ``c`` may take an entry. All room
bits are low in reset and until ``STATUS.READY``.

An interconnect that presents a request only in a cycle in which its class's
room bit is high never sees ``s_req_ready`` low after ``STATUS.READY``, and
none of its requests waits in the holding buffer. An interconnect that
ignores the bits can fill the holding buffer with requests of a class that
has no room. The channel then stalls until that class frees an entry, and
requests of other classes wait behind it. For example, with
``TRK_QUOTA[3].MAX`` = 4 and four requests of class 3 in flight, a fifth
request of class 3 waits in the holding buffer. A request of class 5 to
another line presented next enters a tracker entry at its handshake, because
it may pass the class 3 request. A sixth request of class 3 then fills the
buffer, and ``s_req_ready`` stays low until a class 3 entry retires.

Snoops and responses
~~~~~~~~~~~~~~~~~~~~

+------+---------------+-----------------+--------------+-----------+---------+
| Code | Snoop         | Sent for        | Owner in E   | Sharer in | Node in |
|      |               |                 | or M         | S         | I       |
+======+===============+=================+==============+===========+=========+
| 0    | SnpShared     | ReadShared of a | line (dirty  | keeps S,  | I, no   |
|      |               | line held       | if M), keeps | no line   | line    |
|      |               | unique          | S            |           |         |
+------+---------------+-----------------+--------------+-----------+---------+
| 1    | SnpInvalidate | ReadUnique,     | line only if | goes to   | I, no   |
|      |               | Upgrade,        | M (dirty),   | I, no     | line    |
|      |               | WriteUnique,    | goes to I    | line      |         |
|      |               | evictions from  |              |           |         |
|      |               | the filter      |              |           |         |
+------+---------------+-----------------+--------------+-----------+---------+
| 2    | SnpOnce       | ReadOnce of a   | line (dirty  | not sent  | I, no   |
|      |               | line held       | if M), keeps |           | line    |
|      |               | unique          | its state    |           |         |
+------+---------------+-----------------+--------------+-----------+---------+

Each node named in ``m_snp_targets`` answers the snoop exactly once, with the
snoop's ID. The columns on the right are the answers that the requester rules
below ask for. ``s_srsp_state`` encodes the state the node kept: I 0, S 1,
unique (E or M) 2. The home node does not use it, because the filter state
after a transaction is fixed at its lookup and does not depend on the answers.
A snoop's responses are complete when every target has answered.

Completions
~~~~~~~~~~~

+------------------+--------+----------------------------------------------+
| Field            | Value  | Meaning                                      |
+==================+========+==============================================+
| ``m_cmp_opcode`` | 0      | Comp, no line                                |
|                  +--------+----------------------------------------------+
|                  | 1      | CompData, carries the line                   |
+------------------+--------+----------------------------------------------+
| ``m_cmp_state``  | 0      | I, the requester keeps no copy               |
|                  +--------+----------------------------------------------+
|                  | 1      | S                                            |
|                  +--------+----------------------------------------------+
|                  | 2      | E                                            |
|                  +--------+----------------------------------------------+
|                  | 3      | M, the line is dirty                         |
+------------------+--------+----------------------------------------------+

A completion for ReadShared, ReadUnique or Upgrade without the error bit
expects a CompAck carrying its ``m_cmp_home_id``. No other completion does.

Requester rules
---------------

The home node relies on the following rules for the nodes. The requester
models of the testbench keep them, and a system must keep them too, because
the decision table and the absence of deadlock depend on them.

* A node answers every snoop without waiting for any of its own requests, and
  always accepts completions.
* It sends CompAck as soon as the completion arrives, before it installs the
  line (installing may need a WriteBack, which may wait at the home node), and
  it answers snoops to that line from its fill buffer until the line is
  installed. It sends no CompAck for a completion with the error bit.
* It keeps a line that it writes back or evicts until the Comp, and answers
  snoops from that copy. SnpOnce gets the line and the copy is kept.
  SnpShared and SnpInvalidate get the line if it is dirty, and the copy is
  then treated as I.
* It does not drop a line while its Upgrade of that line is outstanding. If
  the line is invalidated meanwhile, it accepts CompData instead of Comp.
* It issues ReadUnique, ReadOnce and WriteUnique only for lines it does not
  hold. A non-caching node never holds a line. Clean lines may be dropped
  silently.
* It answers snoops as the table of snoops above shows. A line in its fill
  buffer answers as the granted state would in the cache: SnpShared turns E
  or M into S and gives the line, and SnpInvalidate drops it, with the line
  if it is M. A clean copy in its write-back buffer answers SnpShared and
  SnpInvalidate with I and no line.
* Its requests for one line reach the home node in the order it sent them.
  A node that cannot rely on that order must not send a request for a line
  while its own WriteBack or Evict of that line waits for its Comp.
* A snoop response comes at the earliest in the cycle after the snoop's
  handshake, and a CompAck at the earliest in the cycle after its
  completion's handshake.

Snoop filter
------------

Entries
~~~~~~~

A filter entry holds a valid bit, a unique bit, a 16-bit presence vector with
one bit per caching node, and the tag. We write the filter state of a line
as miss when no valid entry of its set has its tag, as Shared(P) for a valid
entry with the unique bit clear and presence vector P, and as Unique(o) for a
valid entry with the unique bit set and only bit ``o`` in the presence
vector. Node ``o`` may then hold the line in E or M.

An entry whose presence vector would become empty is invalidated instead.
The filter may keep a presence bit for a node that no longer holds the line,
after a silent clean drop, a snoop answered I, or a read that returned an
error. Such a stale bit only costs a snoop that is answered I. The filter
never lacks the bit of a node that holds the line: at every lookup of a line,
every node that holds it has its bit set, unless the line sits in a BIB entry,
and then the request waits (see Back-invalidation). A non-caching node never
has a presence bit. A copy in a node's write-back buffer counts as held until
the home node looks up its WriteBack or Evict. From then on the node's bit
may be clear while the copy waits for its Comp, and the copy still answers
snoops as the requester rules say.

NRU bits and victims
~~~~~~~~~~~~~~~~~~~~

Each set has one NRU (not recently used) bit per way. ReadShared, ReadUnique
and Upgrade that find their line, and every allocation, set the bit of the
way. If all 16 bits are then set, the other 15 are cleared. Nothing else
changes an NRU bit: ReadOnce, WriteUnique, WriteBack and Evict never do, and
invalidating an entry does not, so an invalid way may keep its bit set.

ReadShared, ReadUnique and Upgrade allocate an entry when they miss. The
victim way is:

1. the lowest invalid way;
2. otherwise the lowest valid way that is not busy and whose NRU bit is clear;
3. otherwise the lowest way that is not busy.

A way is busy from the lookup that finds a line in it, or allocates a line
into it, until that transaction retires. A transaction that invalidates its
entry still holds the way, which is why the first rule takes an invalid way
whether or not it is busy. When every way of the set is valid
and busy, the request waits and looks the filter up again after a
transaction that holds a way of the set has retired. A valid victim moves to
the BIB (see Back-invalidation), and when the request may not take a BIB
entry (see Resources) it waits instead and looks the filter up again after
one is freed. In both cases the victim is chosen at the new lookup. While
another request holds the reservation for the set, every lookup of the set
waits (see Bounded waits).

With one request at a time no way is ever busy at a lookup, and the victim of
every allocation follows from the filter and NRU state alone. For example, in
a full set where ways 0 to 5 have their NRU bit set, the victim is way 6.
After the allocation ways 0 to 6 have their bit set. Had ways 0 to 14 been
set, the victim would have been way 15, and after its allocation only way 15
would have its bit set.

Decision table
~~~~~~~~~~~~~~

The lookup of a request finds the line's filter state and applies the table
below. Here ``r`` is the requester, ``P`` the presence vector and ``o`` the
unique owner. Each cell lists the snoop, the slice access, the completion and
the filter state after the transaction, which is written at the lookup.

+-------------+-------------------+-------------------------------------------+
| Request     | Filter state      | Outcome                                   |
+=============+===================+===========================================+
| ReadShared  | miss              | allocate; slice read; CompData E;         |
|             |                   | Unique(r)                                 |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | slice read; CompData S; Shared(P+r)       |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | SnpShared o; data from o, else slice      |
|             | not r             | read; dirty data also written to the      |
|             |                   | slice; CompData S; Shared(o+r)            |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | slice read; CompData E; Unique(r)         |
+-------------+-------------------+-------------------------------------------+
| ReadUnique  | miss              | allocate; slice read; CompData E;         |
|             |                   | Unique(r)                                 |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | SnpInvalidate P-r (none if empty); slice  |
|             |                   | read at once; CompData E; Unique(r)       |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | SnpInvalidate o; dirty data passed as     |
|             | not r             | CompData M, else slice read, CompData E;  |
|             |                   | Unique(r)                                 |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | slice read; CompData E; Unique(r)         |
+-------------+-------------------+-------------------------------------------+
| Upgrade     | miss              | as ReadUnique                             |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | r in P: SnpInvalidate P-r (none if        |
|             |                   | empty), Comp state E (no data); r not in  |
|             |                   | P: as ReadUnique. Unique(r)               |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | as ReadUnique                             |
|             | not r             |                                           |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | Comp state E                              |
+-------------+-------------------+-------------------------------------------+
| ReadOnce    | miss              | slice read; CompData I; no change         |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | slice read; CompData I; no change         |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | SnpOnce o; its data, else slice read;     |
|             | not r             | CompData I; no change                     |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | slice read; CompData I; no change         |
+-------------+-------------------+-------------------------------------------+
| WriteUnique | miss              | slice write with the request's strobes;   |
|             |                   | Comp I after B                            |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | SnpInvalidate P-r (none if empty); slice  |
|             |                   | write with strobes after the responses;   |
|             |                   | entry invalidated; Comp after B           |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | SnpInvalidate o; dirty data merged under  |
|             | not r             | the request's strobes (request bytes      |
|             |                   | win), then a full-line write; else write  |
|             |                   | with strobes; entry invalidated; Comp     |
|             |                   | after B                                   |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | slice write with strobes; entry           |
|             |                   | invalidated; Comp after B                 |
+-------------+-------------------+-------------------------------------------+
| WriteBack   | miss              | drop data; Comp I                         |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | r in P: drop, remove r; else drop; Comp I |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | drop; Comp I                              |
|             | not r             |                                           |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | slice write (full line); entry            |
|             |                   | invalidated; Comp I after B               |
+-------------+-------------------+-------------------------------------------+
| Evict       | miss              | Comp I                                    |
|             +-------------------+-------------------------------------------+
|             | Shared(P)         | remove r; Comp I                          |
|             +-------------------+-------------------------------------------+
|             | Unique(o), o is   | Comp I                                    |
|             | not r             |                                           |
|             +-------------------+-------------------------------------------+
|             | Unique(r)         | entry invalidated; Comp I                 |
+-------------+-------------------+-------------------------------------------+

Notes on the table:

* ``P-r`` is P without r. The requester's own presence bit is treated as
  stale for ReadUnique, ReadOnce and WriteUnique, which it issues only for
  lines it does not hold. A non-caching requester is never in P, so for it
  ``P-r`` is P.
* "Allocate" takes a victim way as above, and "remove r" invalidates the
  entry if P then becomes empty. "No change" leaves entry and NRU bits as
  they were.
* A snoop goes out as one message to all its targets. When ``P-r`` is empty
  no snoop is sent.
* Every Comp of WriteUnique, WriteBack and Evict has state I.
* The CompData of a read carries the line from a snoop response if one
  carried it, otherwise the line of the slice read. CompData M is given only
  for a ReadUnique (or an Upgrade treated as one) whose owner answered with
  dirty data, and that data is not written to the slice. Only a ReadShared
  writes snooped dirty data to the slice and only a WriteUnique merges it.
  The line that a ReadOnce gets from SnpOnce is never written.
* A WriteUnique whose snoop brings dirty data writes the whole line with
  every strobe set: the request's bytes where its strobes are set, the
  snooped bytes elsewhere.
* The slice write of a WriteBack, and of dirty data returned to a ReadShared,
  has every strobe set. Dirty data returned to a ReadShared is written because
  MESI has no shared dirty state.

Order of events in a transaction
--------------------------------

A transaction is active from its lookup until it retires. The lookup writes
the filter and, if the transaction snoops, sends its snoop to the snoop
channel, where it leaves in its turn. The rest follows these rules.

* Slice reads. A read is made at once where no snoop can supply the line:
  every read without a snoop, and ReadUnique and Upgrade on a Shared line,
  whose sharers return no line. Where the snoop goes to a unique owner
  (ReadShared, ReadUnique, Upgrade and ReadOnce on Unique(o)), the slice is
  read only after all responses are in, and only if none carried a line.
* Slice writes. A WriteBack on Unique(r), and a WriteUnique without a snoop,
  write at once. A WriteUnique with a snoop writes after all responses, so
  that dirty data can be merged. A ReadShared on Unique(o) writes after the
  responses, and only if one carried dirty data.
* Completions. No completion is sent before all of the transaction's snoop
  responses are in, so no node is granted a unique line, and no WriteUnique
  completes, while another node may still hit on an old copy. A CompData
  also waits for its line. The Comp of a WriteUnique, and of a WriteBack that
  writes the slice, waits for the B. A ReadShared whose owner returned dirty
  data sends its CompData S after the responses, without waiting for its
  write.
* Retire. A transaction retires when all its snoop responses, the R or B of
  every slice access it made, its completion's handshake on ``m_cmp`` and its
  CompAck (if one is expected) are in. An R, a B or the completion counts
  from the cycle after its handshake, the CompAck from the second cycle
  after it and the last snoop response from the third. The transaction
  retires in the first cycle in which all have counted. Only a CompAck, or
  the B of the write of a ReadShared whose owner returned dirty data, can
  come after the completion, because that CompData S does not wait for the
  write. So a transaction whose CompAck is the last retires two cycles after
  the CompAck's handshake, a ReadShared whose B is the last retires in the
  cycle after the B's handshake, and one that expects no CompAck retires in
  the cycle after its completion's handshake. At most one transaction
  retires a cycle, so a retire can wait behind others. Its tracker entry,
  and so its home ID and snoop ID, can be taken by a new request from the
  next cycle on, which is also the first cycle in which the entry counts in
  ``s_req_room``. Only then is the next request of its line looked up, so a
  later transaction never overtakes a write to the slice or a line still on
  its way to a node.

Every transaction makes at most one slice access and sends at most one
snoop. Because a line has at most one active transaction, and a line in the
BIB has none, at most one snoop and at most one slice access of a line are
outstanding at any time.

A ReadOnce returns the line as it was when the home node got it, from the
owner's response or from the slice. An owner keeps its line after SnpOnce
and may store to it again before the CompData reaches the reader, so the
reader can see a value that is already older than the owner's.

Back-invalidation
-----------------

An allocation that finds no invalid way evicts a valid entry. In the same
lookup, the victim's line and presence vector and the class of the evicting
request move to a free BIB entry ``k``, SnpInvalidate goes to every node in
the victim's presence vector with snoop ID ``64 + k``, and the way takes the
new line. The evicting transaction goes on at once and never waits for the
BIB entry.

When all responses of the BIB entry are in and one carried dirty data, the
entry writes that line to the slice with AXI ID ``64 + k``, the evicting
request's class in AWUSER and every strobe set. Clean lines in responses are
discarded. The entry is freed when its responses are in and, if it wrote,
its B has arrived. Until then every request to its line waits, whatever its
opcode, and looks the filter up again after the entry is freed. A BIB entry
sends no completion.

Ordering
--------

Requests to one line
~~~~~~~~~~~~~~~~~~~~

Requests to one line are looked up in the order of their ``s_req``
handshakes, whatever their nodes and classes, and a request is looked up only
after the transaction before it on its line has retired. One transaction per
line is active at a time, so the transactions of a line take effect, complete
and retire in arrival order and never overlap. For example, node 4 sends
WriteBack X in class 2 and then ReadShared X in class 7. The ReadShared is
looked up after the WriteBack's B and retire, finds X missing from the
filter, and reads the line that the WriteBack wrote.

A line in a BIB entry blocks every request to it until the entry is freed.
A request that gets an error completion takes no part in line order.

Requests to one filter set
~~~~~~~~~~~~~~~~~~~~~~~~~~

Lookups of one set act in lookup order, and each sees the filter and NRU
state that every earlier lookup left, including the lookup in the cycle
before it. This holds for every opcode: a WriteBack, ReadOnce, WriteUnique or
Evict looked up in the cycle after the lookup that evicted its line to the
BIB waits for the BIB entry like an allocating request. Back-to-back lookups of one set therefore have the same outcome as
lookups far apart. In particular, a line evicted by one lookup is in the BIB
for every later lookup, including the next cycle's, and a request for it
waits.

When every way of a set is valid and busy, a request that needs to allocate
waits as described under NRU bits and victims. The reservation (see
Bounded waits) decides which waiting request gets a way first.

Resources
~~~~~~~~~

* Tracker quota. A request whose class may not take a tracker entry waits
  in the holding buffer (see Acceptance and room).
* BIB full. A request that needs a victim waits when no BIB entry is free,
  or when its class holds ``BIB_QUOTA[c].MAX`` entries, or when it may not
  take an entry under the reservation below. It looks the filter up
  again after a BIB entry is freed, and the victim is chosen at that new
  lookup. Requests that need no victim go on.
* Slice room. A class without room at the slice waits and never holds the
  port, though a bit that falls just after its access was chosen costs the
  port one idle cycle (see Manager port).
* Backpressure on ``m_snp`` or ``m_cmp`` delays the transactions that wait
  for those channels and nothing is lost.

Class ``c`` may take a BIB entry while it holds fewer than
``BIB_QUOTA[c].MAX`` entries and either fewer than ``BIB_QUOTA[c].RESERVE``
or there are more free BIB entries than the unused BIB reserves of all
classes together, the tracker rule applied to the 16 BIB entries. A BIB
entry is charged to the class of the request that evicted its line, from the
cycle after that lookup until the cycle after the entry is freed.

Only the intake waits for free entries. A tracker or BIB entry waits only
for snoop responses, the slice, the completion channel and CompAck, and the
requester rules keep each of these independent of new requests. With the
requester rules kept and a slice that answers every access, no set of
requests can wait on each other for ever.

Bounded waits
~~~~~~~~~~~~~

One reservation keeps the wait of a request for a way or a BIB entry
bounded, whatever other requests do. It is held by at most one request at a
time, the holder, together with the holder's set.

* A request waits for a resource from a lookup that ends with it waiting
  because every way of its set is busy, because it may not take a BIB entry
  (none free, or its class at its limit under the BIB quota rule) or because
  of the reservation, until one of its lookups ends active or waiting for its
  line in the BIB. It keeps waiting while its next lookup is in the pipeline.
* When no request holds the reservation and requests wait, the reservation
  is given in the next cycle to the oldest of them, in the order in which
  their requests entered the tracker. The holder is looked up again at once,
  and a lookup of it that was already in the pipeline is repeated if it ends
  waiting.
* The holder keeps the reservation until one of its own lookups ends active
  or waiting for its line in the BIB. The second happens when the request
  was given the reservation after its line had been evicted while it waited.
  While the reservation is held, the BIB frees and retires
  that would wake a waiting request wake only the holder, and the release
  wakes every waiting request, which is looked up again.
* While the reservation is held, a lookup of another request waits if it
  needs a BIB entry, or if it is of the holder's set, whatever it needs. The
  holder's own lookups follow the ordinary rules. Whether a lookup belongs
  to the holder is judged when it takes its decision, so a lookup of the new
  holder that was issued before the reservation was given counts as the
  holder's.

Because no other lookup takes a BIB entry or touches the holder's set while
it holds the reservation, the ways of its set only become free and the BIB
entries only free up. The holder allocates at its first lookup that starts
after a transaction holding a way of its set has retired, and it takes a BIB
entry at its first lookup that starts after a BIB entry was freed with its
class able to take one. A software write that lowers its class's
``BIB_QUOTA.MAX`` can lengthen that wait until the class drains. The
reservation goes to the oldest waiting request and is never given to a
younger one while an older one waits, so a waiting request holds it after at
most the current holder and the requests older than it, 63 at the most,
have held it. An older request that starts to wait while a younger one holds
the reservation waits for that holder too. Between a
release and the next assignment there is one cycle in which lookups are not
held back. A reset clears the reservation and every wait.

What is free
~~~~~~~~~~~~

* The order of lookups, snoops, slice accesses and completions of different
  lines. Transactions of different lines overlap freely.
* The order between a snoop and a completion of different transactions, also
  when both go to one node.
* Which of several completions that are ready goes first, and likewise for
  snoops and slice accesses.
* The tracker entry (home ID) and BIB entry (snoop ID) used.
* The order of an error completion against every other message.

Examples
--------

ReadUnique on a shared line
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Nodes 2 and 5 hold line X in S, and the filter has X as Shared with bits 2
and 5. Node 9 sends ReadUnique X. The lookup writes the entry as Unique(9),
sets the way's NRU bit, and sends SnpInvalidate X with targets 0x0024 and
the snoop ID of node 9's tracker entry. Sharers return no line to
SnpInvalidate, so the slice read goes out at once, with the same slot as AXI
ID and node 9's class in ARUSER. Say the R beat arrives first. The home node
keeps the line until both responses (no line) are in, then sends CompData E
with the slice's line to node 9. Node 9 answers with CompAck carrying the
completion's home ID, and the transaction retires. If the filter had kept a
stale bit for node 9, the targets would still be 0x0024.

A ReadShared X from node 5 that arrived meanwhile has waited behind the
ReadUnique. It is now looked up, finds Unique(9), sends SnpShared to node 9
and, if node 9 answers with the line, completes with CompData S carrying it
and leaves X as Shared with bits 5 and 9. If node 9 has stored to X
meanwhile, its line is dirty and is also written to the slice, and the
ReadShared retires after that write's B.

A back-invalidation
~~~~~~~~~~~~~~~~~~~

Every way of a set is valid, none is busy, and ways 0 to 5 have their NRU bit
set. Node 3 sends ReadShared Y, which misses. The victim is way 6, which holds
line V as Unique(1), and node 1 has V in M. In the lookup, V moves to a free
BIB entry ``k``, SnpInvalidate V goes to node 1 with snoop ID ``64 + k``, and
way 6 takes Y as Unique(3) with its NRU bit set. Node 3's transaction reads Y
from the slice and completes with CompData E without waiting for the BIB
entry.

Node 1 answers with its dirty line and goes to I. The BIB entry writes V to
the slice with AXI ID ``64 + k``, node 3's class in AWUSER and every strobe
set, and is freed by the B. A ReadShared V from node 8 that is looked up
while the entry is valid, even in the cycle right after the lookup of Y,
waits for it. Its next lookup misses, allocates a way and reads from the
slice the line that node 1 wrote.

Manager port
------------

+--------------+--------------------------------------------------------------+
| Access       | Form                                                         |
+==============+==============================================================+
| Slice read   | AR with ARID = the tracker slot (0 to 63), ARADDR ``{laddr,  |
|              | slice_id, 6'b0}``, ARLEN 0, ARSIZE 6, ARBURST INCR, ARLOCK   |
|              | 0, ARCACHE 0b0011, ARPROT 0, ARQOS 0, ARUSER = the request's |
|              | class. One R beat, RLAST is ignored.                         |
+--------------+--------------------------------------------------------------+
| Slice write  | AW with AWID = the slot (0 to 79), the same address and      |
|              | attributes, AWUSER = the request's class, or for a BIB write |
|              | the class of the request that evicted the line. One W beat   |
|              | with WLAST set. WSTRB is the request's strobes for a         |
|              | WriteUnique without snooped data, and all ones otherwise.    |
|              | WDATA bytes whose strobe is clear are undefined.             |
+--------------+--------------------------------------------------------------+

An ID has at most one access outstanding, so the slice may answer in any
order. W beats follow the order of their AWs, and as AXI allows a W beat may
come before its AW. ``m_axi_rready`` and ``m_axi_bready`` are high whenever
the home node is out of reset and initialized. RRESP and BRESP of SLVERR or
DECERR are errors, and OKAY or EXOKAY are normal.

A read of class ``c`` is presented (ARVALID raised) only in a cycle in which
``m_axi_arroom[c]`` is high, and then stays presented until its handshake as
AXI requires, even if the room bit falls. Writes follow ``m_axi_awroom`` the
same way, and W beats are not gated. A class without room never holds the
port. An access is chosen by the room bits of one cycle and presented in the
next only if its bit is still high, also when it is chosen in the cycle it
is made. If the bit has fallen, that access leaves the port idle for the
cycle and can be chosen again from the next cycle on. Another access can be
chosen in the idle cycle and is then presented in the one after under the
same rule. For example, reads of classes ``c`` and ``d`` wait with both bits
low, and both rise in cycle t. If the read of ``c`` is chosen in t and bit
``c`` falls in t+1 while bit ``d`` stays high, ARVALID is low in t+1 and the
read of ``d`` is presented in t+2. A class is therefore served only when its
bit stays high for two cycles in a row. The slice's bits fall when the slice
takes a request or its quotas are written, and they are low while a request
waits in its holding buffer and while its ARREADY or AWREADY is held low by
reset, the init sweep, a state reset or ``CTRL.QUIESCE`` (Interface
specification, Acceptance and class room). With the room bits tied high the
port is a plain AXI4 manager.

Errors
------

Every error is logged: ``ERR_COUNT`` counts it, ``IRQ_STATUS.ERROR`` is set,
and if ``ERR_INFO.VALID`` is clear its code, node, ID and line are captured in
``ERR_INFO`` and ``ERR_ADDR`` with VALID set. An error never stops the home
node. Errors are never dropped on their way to the log: a slice read error
and a slice write error in one cycle, or errors of several units in one
cycle, are each counted in ``ERR_COUNT``, in every cycle.

Request errors
~~~~~~~~~~~~~~

A request whose address bits [8:6] differ from ``slice_id`` is logged as
``ERR_WRONG_SLICE``. Otherwise a request with opcode 7, or with a
caching-only opcode (ReadShared, ReadUnique, Upgrade, WriteBack, Evict) from
a node 16 to 31, is logged as ``ERR_BAD_OPCODE``. Such a request touches
nothing: no lookup, no snoop, no slice access. It holds a tracker entry
until its completion, which has the error bit and state I. That completion
is CompData for ReadShared, ReadUnique and ReadOnce (its line has no
meaning) and Comp for every other opcode. It expects no CompAck.

Slice errors
~~~~~~~~~~~~

A slice read answered SLVERR or DECERR gives CompData with the error bit and
state I, which expects no CompAck, and is logged as ``ERR_SLICE_READ``. The
filter keeps the state that the lookup wrote, so the requester's bit is then
stale.

A write answered SLVERR or DECERR is logged as ``ERR_SLICE_WRITE``. For a
WriteUnique or WriteBack the Comp carries the error bit. The write of dirty
data for a ReadShared, whose CompData has already gone, and a BIB write are
only logged. The slice may then hold stale data for the line.

Protocol errors
~~~~~~~~~~~~~~~

A message that no state expects is logged and the home node goes on.

* A snoop response with an ID that has no snoop outstanding, or from a node
  that was not a target or has already answered, is dropped and does not
  count as an answer (``ERR_SRSP_UNEXPECTED``).
* A response with dirty data to a snoop of a line that the filter had as
  Shared counts as the node's answer, and its data is discarded
  (``ERR_SRSP_DIRTY_SHARED``).
* A second response with dirty data to one snoop counts as the node's answer,
  and its data is discarded (``ERR_SRSP_DIRTY_TWICE``). The first one's data
  is used.
* A CompAck for a tracker entry that does not expect one (free, error
  completion, no CompAck due, or already acknowledged) is dropped
  (``ERR_ACK_UNEXPECTED``).

A response to SnpInvalidate with a clean line is outside the requester rules.
The home node may use the line as it would use a slice read, or ignore it.

Filter ECC
~~~~~~~~~~

Each filter way is protected by SECDED. A correctable error is corrected in
the lookup, the corrected row is written back, ``ECC_CORR`` counts one, and
``IRQ_STATUS.ECC_CORR`` is set. An uncorrectable way is logged as
``ERR_FILTER_UNCORR`` and treated as invalid. The coherence of the line it
held is then lost, and software must reset the home node, the requesters and
the slice. ``ECC_UNCORR`` counts the lookups that found an uncorrectable way.
The row is written back with the bad ways invalid.

Errors can be injected for test through ``FILTER_INJECT``. A lookup writes
its filter row when it changes an entry of the set or writes back a
corrected row. The next row so written after ``SINGLE`` or ``DOUBLE`` is set
stores way ``WAY`` with data bit 0 of its 64-bit word flipped (``SINGLE``)
or data bits 0 and 1 flipped (``DOUBLE``, which wins when both are set), and
both bits clear in the same cycle. The next lookup of that set then finds a
correctable or an uncorrectable way, whether the way is valid or not. Data
bit 0 is bit 0 of the entry's tag. The init sweep never injects.

Error codes
~~~~~~~~~~~

+------+---------------------------+-----------+-------------+----------------+
| Code | Name                      | Node      | ID          | Line           |
+======+===========================+===========+=============+================+
| 1    | ``ERR_WRONG_SLICE``       | requester | transaction | request        |
|      |                           |           | ID          | address        |
+------+---------------------------+-----------+-------------+----------------+
| 2    | ``ERR_BAD_OPCODE``        | requester | transaction | request        |
|      |                           |           | ID          | address        |
+------+---------------------------+-----------+-------------+----------------+
| 3    | ``ERR_SLICE_READ``        | 0         | slot        | the access's   |
|      |                           |           |             | line           |
+------+---------------------------+-----------+-------------+----------------+
| 4    | ``ERR_SLICE_WRITE``       | 0         | slot        | the access's   |
|      |                           |           |             | line           |
+------+---------------------------+-----------+-------------+----------------+
| 5    | ``ERR_SRSP_UNEXPECTED``   | responder | snoop ID    | the snooped    |
|      |                           |           |             | line, or 0     |
+------+---------------------------+-----------+-------------+----------------+
| 6    | ``ERR_SRSP_DIRTY_TWICE``  | responder | snoop ID    | the snooped    |
|      |                           |           |             | line           |
+------+---------------------------+-----------+-------------+----------------+
| 7    | ``ERR_SRSP_DIRTY_SHARED`` | responder | snoop ID    | the snooped    |
|      |                           |           |             | line           |
+------+---------------------------+-----------+-------------+----------------+
| 8    | ``ERR_ACK_UNEXPECTED``    | 0         | home ID     | 0              |
+------+---------------------------+-----------+-------------+----------------+
| 9    | ``ERR_FILTER_UNCORR``     | 0         | way         | the set, in    |
|      |                           |           |             | the set bits,  |
|      |                           |           |             | with the tag   |
|      |                           |           |             | bits 0         |
+------+---------------------------+-----------+-------------+----------------+

The snooped line of a response error is the line of the snoop with that ID
while one is outstanding. An unexpected response to an ID with no snoop
outstanding logs line 0. The line is captured as address bits [47:9]. ``ERR_ADDR`` reads bits [8:0]
as zero, also for a request with the wrong slice.

Registers
---------

Registers are 32 bits wide at word addresses, with the slice's conventions.
Reads of undefined addresses return zero with PSLVERR. Writes to undefined
addresses and to read-only registers are ignored and answered PSLVERR. PSTRB
must be all ones on writes, and other strobes give PSLVERR and no write. Every
access completes with PREADY high in its access phase (no wait states).

+--------+--------------+--------+------------+-------------------------------+
| Offset | Name         | Access | Reset      | Fields                        |
+========+==============+========+============+===============================+
| 0x000  | ID           | RO     | 0x41544E01 | Identification                |
+--------+--------------+--------+------------+-------------------------------+
| 0x004  | CONFIG       | RO     | see notes  | [3:0] SET_W, [13:8] tracker   |
|        |              |        |            | entries - 1, [20:16] BIB      |
|        |              |        |            | entries - 1                   |
+--------+--------------+--------+------------+-------------------------------+
| 0x00C  | STATUS       | RO     | 0          | [0] READY (init sweep done),  |
|        |              |        |            | [1] IDLE                      |
+--------+--------------+--------+------------+-------------------------------+
| 0x010  | IRQ_STATUS   | W1C    | 0          | [0] ERROR (an error was       |
|        |              |        |            | logged), [1] ECC_CORR         |
+--------+--------------+--------+------------+-------------------------------+
| 0x014  | IRQ_MASK     | RW     | 0          | same bits as IRQ_STATUS       |
+--------+--------------+--------+------------+-------------------------------+
| 0x018  | ERR_COUNT    | RW     | 0          | errors logged, saturating (a  |
|        |              |        |            | write clears)                 |
+--------+--------------+--------+------------+-------------------------------+
| 0x01C  | ERR_INFO     | RO     | 0          | first error since the log was |
|        |              |        |            | cleared: [3:0] code, [12:8]   |
|        |              |        |            | node, [23:16] ID, [31] VALID  |
+--------+--------------+--------+------------+-------------------------------+
| 0x020  | ERR_ADDR_LO  | RO     | 0          | [31:0] address bits [31:0] of |
|        |              |        |            | the first error's line        |
+--------+--------------+--------+------------+-------------------------------+
| 0x024  | ERR_ADDR_HI  | RW     | 0          | [15:0] address bits [47:32]   |
|        |              |        |            | (read only), [31] CLEAR       |
|        |              |        |            | (write 1 to clear the log,    |
|        |              |        |            | reads 0)                      |
+--------+--------------+--------+------------+-------------------------------+
| 0x040  | ECC_CORR     | RW     | 0          | corrected filter rows,        |
|        |              |        |            | saturating (a write clears)   |
+--------+--------------+--------+------------+-------------------------------+
| 0x044  | FILTER_INJEC | RW     | 0          | [0] SINGLE, [1] DOUBLE, [7:4] |
|        | T            |        |            | WAY. SINGLE and DOUBLE clear  |
|        |              |        |            | when used                     |
+--------+--------------+--------+------------+-------------------------------+
| 0x048  | ECC_UNCORR   | RW     | 0          | lookups that found an         |
|        |              |        |            | uncorrectable way, saturating |
|        |              |        |            | (a write clears)              |
+--------+--------------+--------+------------+-------------------------------+
| 0x080  | REQ[k]       | RW     | 0          | requests of opcode k (0 to 7) |
| + 4k   |              |        |            | accepted on s_req, saturating |
|        |              |        |            | (a write clears)              |
+--------+--------------+--------+------------+-------------------------------+
| 0x0A0  | FILTER_HIT   | RW     | 0          | lookups that ended active and |
|        |              |        |            | found the line in the filter  |
+--------+--------------+--------+------------+-------------------------------+
| 0x0A4  | FILTER_MISS  | RW     | 0          | lookups that ended active and |
|        |              |        |            | did not find it               |
+--------+--------------+--------+------------+-------------------------------+
| 0x0A8  | SNOOP        | RW     | 0          | snoop messages sent on m_snp  |
+--------+--------------+--------+------------+-------------------------------+
| 0x0AC  | BACK_INV     | RW     | 0          | filter entries evicted to the |
|        |              |        |            | BIB                           |
+--------+--------------+--------+------------+-------------------------------+
| 0x0B0  | DIRTY_RSP    | RW     | 0          | snoop responses counted as    |
|        |              |        |            | answers that carry dirty data |
+--------+--------------+--------+------------+-------------------------------+
| 0x100  | TRK_QUOTA[c] | RW     | see notes  | [6:0] RESERVE (reset 1),      |
| + 4c   |              |        |            | [14:8] MAX (reset 64)         |
+--------+--------------+--------+------------+-------------------------------+
| 0x140  | BIB_QUOTA[c] | RW     | see notes  | [4:0] RESERVE (reset 0),      |
| + 4c   |              |        |            | [12:8] MAX (reset 16)         |
+--------+--------------+--------+------------+-------------------------------+

Notes on the registers:

* ``CONFIG`` reads 0x000F3F0A at full size, 0x000F3F07 in the layout build
  and 0x000F3F02 with ``SET_W`` 2.
* ``STATUS.IDLE`` is set when no tracker entry or BIB entry is valid and no
  snoop or slice access is in flight. Entries waiting for CompAck count as
  valid.
* ``irq`` is high while ``IRQ_STATUS & IRQ_MASK`` is non-zero. Writing 1 to an
  ``IRQ_STATUS`` bit clears it.
* Writing 1 to ``ERR_ADDR_HI.CLEAR`` clears the log: ``ERR_INFO``,
  ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` read zero, and the next error is
  captured. A write with bit 31 clear changes nothing.
* Counters saturate at 0xFFFFFFFF, and a write of any value clears them.
* An event in the same cycle as the write that clears its bit, its counter or
  the log wins: the bit stays set, the counter counts the event after the
  clear, and the log captures the error.
* When several errors occur in one cycle, ``ERR_COUNT`` counts each, and which
  of them the log captures is free.
* The APB port serves accesses during the init sweep.
* The event counters (``REQ``, ``FILTER_HIT`` to ``DIRTY_RSP``, and
  ``ECC_CORR`` and ``ECC_UNCORR``) are exact once the home node is idle. A
  lookup that ends waiting counts in neither ``FILTER_HIT`` nor
  ``FILTER_MISS``, so every request that is not refused counts exactly once
  in one of them, at the lookup that makes it active. ``SNOOP`` counts
  handshakes on ``m_snp``, of tracker and BIB snoops alike. ``DIRTY_RSP``
  counts responses with ``s_srsp_data_valid`` and ``s_srsp_dirty`` that
  count as an answer, also those logged as ``ERR_SRSP_DIRTY_SHARED`` or
  ``ERR_SRSP_DIRTY_TWICE``.
* ``TRK_QUOTA`` follows the slice's ``RD_QUOTA`` rules for the 64 tracker
  entries: a write that would make MAX zero or larger than 64, RESERVE larger
  than MAX, or the sum of all RESERVE fields larger than 63 is refused with
  PSLVERR and changes nothing. ``BIB_QUOTA`` follows them for the 16 BIB
  entries, with MAX at most 16 and the sum of all RESERVE fields at most 15.
  A new quota applies, and the room bits follow it, from the fourth cycle
  after the write's access phase, and requests or lookups in the three cycles
  before may be judged by either quota. A class that holds more entries than
  a lowered MAX keeps them and takes no new one until it is below.

Performance
-----------

The filter takes one lookup a cycle, sustained, and the home node sends one
snoop, one completion, one AR and one AW with its W a cycle, and takes one
snoop response, one R and one B a cycle.

+---------------+------------------------------------+------------------------+
| Figure        | Conditions                         | Target                 |
+===============+====================================+========================+
| Added read    | One ReadShared at a time that      | Cycles from the        |
| latency       | needs no snoop (a miss with an     | ``s_req`` handshake to |
|               | invalid way, or a Shared line),    | the AR handshake, plus |
|               | presented no earlier than the      | cycles from the R      |
|               | cycle in which the previous        | handshake to the       |
|               | transaction of its line retires    | ``m_cmp`` handshake:   |
|               | (Order of events in a              | at most 8              |
|               | transaction). ARREADY, the room    |                        |
|               | bits and ``m_cmp_ready`` high.     |                        |
+---------------+------------------------------------+------------------------+
| Completion    | ReadOnce, and ReadShared of lines  | CompData handshakes in |
| throughput    | already Shared, never two in       | at least 95% of 20,000 |
|               | flight on one line, presented      | cycles                 |
|               | whenever the room bits allow.      |                        |
|               | ``m_cmp_ready`` high, CompAck in   |                        |
|               | the cycle after each completion.   |                        |
|               | The slice gives each R beat 20     |                        |
|               | cycles after its AR handshake,     |                        |
|               | without backpressure.              |                        |
+---------------+------------------------------------+------------------------+
| Allocation    | The filter full, so that every     | At least 10,000        |
| throughput    | ReadShared misses and evicts a     | allocations in 20,000  |
|               | valid clean entry. Every snooped   | cycles                 |
|               | node answers 10 cycles after the   |                        |
|               | snoop handshake. Other conditions  |                        |
|               | as above.                          |                        |
+---------------+------------------------------------+------------------------+

One class must not take another's latency. The isolation figure is measured
with two classes and the interconnect following the room bits. The streaming
class sends ReadUnique of new lines whenever its room bit is high, with
``TRK_QUOTA.MAX`` 32, into a full filter, so that every request allocates,
evicts a line held by another node and back-invalidates it. Snooped nodes
answer 10 cycles after the snoop handshake. The protected class, with
``TRK_QUOTA.RESERVE`` 8 and ``BIB_QUOTA.RESERVE`` 2, sends ReadShared of
lines that the filter holds as Shared (no snoop, no allocation), one in four
cycles on average. The slice answers each read 20 cycles after its AR
handshake, with ARREADY, AWREADY, WREADY and ``m_cmp_ready`` high.

+---------------+------------------------------------+------------------------+
| Figure        | Conditions                         | Target                 |
+===============+====================================+========================+
| Isolation     | As above, 20,000 cycles            | 99th percentile of the |
|               |                                    | protected class's      |
|               |                                    | cycles from ``s_req``  |
|               |                                    | handshake to ``m_cmp`` |
|               |                                    | handshake at most 36,  |
|               |                                    | and as many            |
|               |                                    | completions as it gets |
|               |                                    | without the streamer   |
+---------------+------------------------------------+------------------------+

The bound is the unloaded path (6 cycles to the AR, the slice's 20, and 2
from the R to the completion) plus 8 cycles of arbitration. The issue
arbiter serves the two classes in turn. The AR and completion channels
serve one request a cycle, and the streamer's reads and completions become
ready at most one a cycle, because its lookups do, so neither channel
builds a queue of the streamer's requests in front of a protected one.

The latency target splits as 6 cycles from the request handshake to the AR
and 2 from the R beat to the completion. The BIB is sized for the allocation
figure, because each evicted entry is held for about one snoop round trip.
