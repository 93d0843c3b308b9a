Interface specification
=======================

atacamite-slc is one slice of a memory-side system cache. It holds 1 MiB in
1024 sets of 16 ways with 64-byte lines, takes whole-line requests from an
AXI4 subordinate port, and sends misses and write-backs to the memory
controller on an AXI4 manager port. Sixteen requester classes, carried on
ARUSER and AWUSER, share the slice. Each class has its own way mask, its own
MSHR quota and its own counters. Software configures the slice through an
APB4 port. This document is what verification works from: it states what is
seen at the ports and registers, and the outcome wherever requests meet on
one line or one resource. It describes release 1.0 of the slice.

The snoop-filter home node that sits in front of each slice and keeps its
lines coherent with the cores' caches is a separate block with its own
specification, the document "Home node interface specification"
(``doc/hn_interface.rst``). The slice sees the home node as one more AXI4
requester.

Parameters
----------

=========  ==========  ====================================================
Name       Default     Meaning
=========  ==========  ====================================================
``SET_W``  10          log2 of the set count. 10 gives the full 1 MiB slice,
                       7 gives the 128 KiB build used for layout.
=========  ==========  ====================================================

Ways (16), classes (16), MSHRs (32), read trackers (64), write trackers (32)
and write-back buffer entries (16) are fixed.

Addresses
---------

==============  ====================  ======================================
Bits            Field                 Use
==============  ====================  ======================================
[5:0]           line offset           ignored, requests are whole lines
[8:6]           slice                 must equal ``slice_id``
[SET_W+8:9]     set                   selects the set
[47:SET_W+9]    tag                   stored in the tag array
==============  ====================  ======================================

The line address ``laddr`` is bits [47:9]. Downstream, a line is addressed as
``{laddr, slice_id, 6'b0}``.

Ports
-----

All signals are synchronous to ``clk``. ``rst_n`` is a synchronous,
active-low reset of the whole slice.

==================  =====  ==================================================
Port                Dir    Description
==================  =====  ==================================================
``clk``             in     Clock, about 360 MHz
``rst_n``           in     Synchronous reset, active low
``slice_id[2:0]``   in     Static strap, the value of address bits [8:6]
                           that this slice serves
``irq``             out    Level interrupt, ``IRQ_STATUS & IRQ_MASK`` non-zero.
                           A gate of registers and ``rst_n`` that can
                           glitch between edges, so sample it with ``clk``.
``s_axi_*``         AXI4   Subordinate: 512-bit data, 48-bit address, 8-bit
                           ID, 4-bit ARUSER/AWUSER (the class). Channels AR,
                           R, AW, W, B with the usual signals. ARLOCK,
                           ARCACHE, ARPROT, ARQOS and their AW counterparts
                           are accepted and ignored.
``s_axi_arroom``    out    16 bits, one per class: a read of that class
                           presented in this cycle enters a tracker at once
                           (registered)
``s_axi_awroom``    out    16 bits, the same for writes
``m_axi_*``         AXI4   Manager: 256-bit data, 48-bit address, 5-bit ID
``s_apb_*``         APB4   Completer: 12-bit address, 32-bit data, PSTRB,
                           PPROT (ignored), PREADY, PSLVERR
==================  =====  ==================================================

Reset and initialization
------------------------

While ``rst_n`` is low, ARREADY, AWREADY, WREADY, RVALID, BVALID, ARVALID,
AWVALID, WVALID and PREADY are low, and ``irq`` is low. Each of them is gated
with ``rst_n``, so they are low already before the first rising edge of
``clk`` with ``rst_n`` low. A reset abandons every transaction in flight on
both AXI ports, so the requesters and the memory controller must be reset
together with the slice. There is no other reset domain.

After ``rst_n`` rises the slice sweeps every set to invalid and, at the same
time, clears the 512 PDP sampler histories. This takes one cycle per set or
per history, whichever count is larger, plus a few cycles of pipeline (about
1040 cycles at full size, 530 in the 128 KiB build). During the sweep ARREADY, AWREADY and WREADY stay
low. They may rise in the first cycle after ``STATUS.READY`` is set, and a
request presented then is accepted. The APB port is served from the first
cycle after reset, during the sweep as well. Register writes during the sweep
take effect normally.

Upstream requests
-----------------

Requests are single-beat whole lines (AxLEN = 0). The slice accepts one AR
and one AW per cycle. Each accepted request holds a read tracker (64) or a
write tracker (32) until its response (the last R beat, or the B) is
presented. The tracker is free from the first cycle in which RVALID or
BVALID shows that response, whether or not it is taken then. The trackers
are shared by the classes under the quotas below. W beats are accepted in AW
handshake order, each only after its AW has entered a write tracker (WREADY
may wait for the matching AW).

Acceptance and class room
~~~~~~~~~~~~~~~~~~~~~~~~~

Each address channel has a two-entry holding buffer in front of the
trackers. ARREADY and AWREADY are registers: they are high when the holding
buffer has a free entry, and never depend on the request presented in the
same cycle. An accepted request enters a tracker in the cycle of its
handshake when its class may take one and no older request of the same class
or ID waits in the holding buffer, so the buffer adds no latency. Otherwise
it waits in the holding buffer. Each cycle the oldest waiting request whose
class may take a tracker enters one. A waiting request may pass an older one
of another class unless both carry the same ID.

Class ``c`` may take a read tracker while it holds fewer than
``RD_QUOTA[c].MAX`` of them and either fewer than ``RD_QUOTA[c].RESERVE`` or
there are more free read trackers than the unused reserves of all classes
together (a class's unused reserve is its RESERVE minus the trackers it
holds, or zero). Write trackers follow the same rule with ``WR_QUOTA``. The
rule is the one of the MSHR quotas, so every class can always take its
reserve.

``s_axi_arroom[c]`` is high in a cycle only when a read of class ``c``
presented in that cycle, with ARREADY high, would enter a tracker in that
cycle. It is a register, computed from the trackers held at the end of the
previous cycle, and a tracker whose response RVALID or BVALID shows in this
cycle counts as free. It is low when class ``c`` may not take a tracker, and
also while any request waits in the holding buffer, because whether a new
request may pass a waiting one depends on its ID. With the buffer empty, and
outside the three cycles after a quota write, the bit is exact: high when
class ``c`` may take a tracker. ``s_axi_awroom`` is the same for writes.
Both are low while ARREADY or AWREADY is held low by reset, the init sweep, a
state reset or ``CTRL.QUIESCE``.

An interconnect that presents a request only when its class's room bit is
high never sees ARREADY or AWREADY low outside reset, the sweeps and
quiesce, and none of its requests waits in the holding buffer. An
interconnect that ignores the bits can fill the holding buffer with requests
of a class that has no room. The channel then stalls until that class frees
a tracker, and requests of other classes wait behind it. For example, with
``RD_QUOTA[3].MAX`` = 8 and eight reads of class 3 in flight, a ninth read
of class 3 waits in the holding buffer. A read of class 5 presented next
enters a tracker at its handshake, because it may pass the class 3 read.
A tenth read of class 3 then fills the buffer, and ARREADY stays low until a
class 3 read completes.

* A read returns the whole 64-byte line in one beat, byte ``i`` of the line
  on RDATA[8i+7:8i], whatever ARSIZE and the low address bits are.
* A write updates byte ``i`` of the line from WDATA[8i+7:8i] where
  WSTRB[i] is set, whatever AWSIZE and the low address bits are. A write with
  no strobe set changes no byte and is answered normally. It is looked up
  and counted like any partial write, so a hit marks the line dirty, and a
  miss allocates the line and fetches it, or bypasses to memory with no
  strobe set.
* A request with AxLEN > 0 is answered SLVERR and never reaches the cache. A
  read gets ARLEN + 1 beats with RRESP SLVERR and RLAST on the last. A write
  has all its AWLEN + 1 W beats accepted and discarded, then one B with
  SLVERR.
* Otherwise a request whose address bits [8:6] differ from ``slice_id`` is
  answered DECERR (one R beat, or one B after its one W beat) and changes
  nothing.
* ARBURST and AWBURST are ignored.

Responses
~~~~~~~~~

=========  =================================================================
Response   When
=========  =================================================================
OKAY       normal completion
SLVERR     burst request; read of a line with an uncorrectable data word; read
           or partial write whose fill from memory returned an error; read of
           a poisoned line; partial write that lands in an uncorrectable word;
           bypassed write that memory answered SLVERR
DECERR     slice mismatch; bypassed write that memory answered DECERR
=========  =================================================================

Read data returned with SLVERR is undefined. A write answered SLVERR because
its fill failed has not been applied. A partial write answered SLVERR because
it landed in an uncorrectable word has had its bytes written, and the word
stays uncorrectable.

Ordering
--------

Responses on one channel with the same ID are returned in acceptance order.
Responses with different IDs may be returned in any order. Reads and writes
are not ordered against each other by ID.

Data seen by a read:

* Writes take effect one at a time. A write accepted after another write's B
  takes effect after it, and two writes with the same ID to the same line
  take effect in acceptance order. The order of other writes that overlap in
  time is free, and each byte then ends with the value of one of them.
* A read returns, for every byte, either the value left by the writes whose B
  was sent before the read's AR handshake (the one of them that took effect
  last, by the rules above), or the value of any write to that byte that was
  accepted before the read's R beat and had no B at the read's AR handshake.
  With one requester that waits for each response before the next request,
  the result is exact.
* A read that misses is answered only after its line has been installed in
  the cache, and a write that misses gets its B only after that too. A
  requester that waits for each response therefore finds the line resident
  on its next access, unless it was evicted by a later lookup.

Every read returns the latest write to its bytes through eviction, the
write-back buffer and refill. Memory seen downstream receives the slice's
dirty data in write order per line.

Cache behaviour
---------------

Classes and way masks
~~~~~~~~~~~~~~~~~~~~~

The class of a request is ARUSER or AWUSER. Any class may hit on a line in
any way. A class allocates new lines only in the ways set in its way mask
(``WAY_MASK[c]``, reset 0xFFFF), and never in a way that is reserved for a
pending fill. These are the class's eligible ways in a set.

Lookups
~~~~~~~

Each request is looked up once. The outcomes are:

=============  ==============================================================
Outcome        Condition and action
=============  ==============================================================
hit            The line is valid in a way. A read returns it, a write updates
               it and marks it dirty. The way is promoted.
merge          The line is waiting for a fill in an MSHR. A read waits for
               the fill, a write merges its bytes into the pending line. The
               reserved way, if any, is promoted as on a hit. Counted as a
               miss.
allocate       Otherwise, with an eligible way: the victim is chosen and
               replaced, an MSHR is taken and the line is fetched. A partial
               write merges its bytes into the fetched line. Counted as a
               miss.
full write     A write with all 64 strobes set that misses is installed at
               once in the victim way, valid and dirty, without a fetch.
               Counted as a miss.
bypass         No eligible way (a zero way mask, every eligible way reserved,
               or under PDP every eligible way protected). A read is fetched
               into an MSHR without a way and answered from it. A write is
               sent to memory with its strobes, and its B follows memory's B.
               Counted as a miss and as a bypass.
=============  ==============================================================

A line is in at most one way and in at most one MSHR. A way reserved for a
pending fill is never chosen as a victim.

When a victim way holds a valid line, that line is evicted (counted as an
eviction of the class that allocated). A dirty victim is written to memory
through the write-back buffer. A read or write of a line that sits in the
write-back buffer is a miss. If the newest buffer entry of the line
holds a whole line (a dirty victim or a cleaned line), the lookup completes
like any other miss, and the line is copied into its MSHR from that entry
instead of being fetched from memory. If the newest entry holds only a
bypassed write's bytes, the request waits until that entry has its B.

A request that cannot proceed waits in an eight-entry replay queue and is
looked up again when the reason has cleared. The reasons are: no MSHR under
its class quota, no write-back buffer entry under the class cap for a dirty
victim or a bypassed write, its line in a write-back buffer entry that holds
only a bypassed write, a write to a line held by a bypass MSHR, and an older
waiting request for the same line. A waiting request is counted only once,
when its lookup finally completes.

* Requests waiting for one line are looked up again in the order in which
  they first waited, and a later request to that line waits behind them.
* Later requests of the same class to other lines, and every other class,
  proceed meanwhile. In particular, later hits of a class that waits for an
  MSHR complete without waiting.
* A freed MSHR goes to the oldest waiting request of its class that needs
  one before any later request of that class takes it, and the same holds
  for write-back buffer entries. A request that needs both (a miss whose
  victim is dirty) keeps its claim on each while it waits for the other, so
  later requests of its class take neither before it.
* One class occupies at most four of the eight entries, and requests that
  start to wait because their class is at its MSHR maximum or its
  write-back cap occupy at most four of them. When a request finds no entry
  it may use, it goes back to the head of its class's queue, and that class
  issues no new request until its own MSHR or buffer count drops or a
  replay entry it may use frees. Other classes keep issuing, and one class
  streaming misses leaves at least four entries to the others.
* A request that already waits keeps its entry when a later lookup finds
  its class at a limit, so that the requests waiting behind it on its line
  keep their order. From then on it waits for that limit like any other
  request, even when four entries wait on limits already, so up to eight
  entries can wait on class limits. No request starts to wait for a class
  limit while four or more entries do.

Victim choice
~~~~~~~~~~~~~

Among the eligible ways, an invalid way is taken first, the lowest index
first. Otherwise the policy chooses, and ties go to the lowest way index.
The replacement state of a set is updated once per lookup, in lookup order,
and never by a fill's arrival, so with one requester that waits for each
response the victim of every allocation can be predicted exactly.

LRU
~~~

Each set keeps a rank from 0 (most recently used) to 15 for every way, a
permutation of 0 to 15 over all 16 ways of the set. After the init sweep,
and after the state reset that selects LRU, way ``w`` has rank ``w``. A hit,
a merge into a reserved way, an allocation and a full write set the way's
rank to 0 and add one to the rank of every way whose rank was below the old
rank. The victim is the eligible way with the largest
rank. Because ranks span all ways, another class's accesses never change the
order among one class's ways.

RRIP policies
~~~~~~~~~~~~~

SRRIP, BRRIP and DRRIP follow the policy specification (Recency-Based Cache
Replacement Policies, sections on SRRIP and BRRIP) with a 2-bit re-reference
prediction value (RRPV) per way. After the state reset that selects one of
them every way has RRPV 3.

* A hit, and a merge into a reserved way, set the way's RRPV to 0.
* An allocation or a full write with no invalid eligible way first ages the
  class's eligible ways: with ``m`` the largest RRPV among them, ``3 - m`` is
  added to each of them, once. The victim is then the lowest-index eligible
  way with RRPV 3. Only the accessing class's eligible ways age, so another
  class's accesses never age a class's lines. When an invalid eligible way
  exists it is taken and nothing ages.
* The new line's RRPV is 2 under SRRIP. Under BRRIP it is 3, or 2 when the
  class's draw succeeds (below).
* DRRIP keeps a 10-bit selector ``PSEL[c]`` per class, 512 after reset. Set
  ``s`` is an SRRIP leader when ``s[L-1:0] == s[SET_W-1:5]`` and a BRRIP
  leader when ``s[L-1:0] == ~s[SET_W-1:5]``, with ``L = SET_W - 5`` (32
  leaders of each kind at both sizes). A miss of class c (a completed lookup
  counted in ``MISS``) in an SRRIP leader adds 1 to ``PSEL[c]`` (saturating at
  1023), in a BRRIP leader subtracts 1 (saturating at 0). Leaders insert by
  their own policy. Other sets insert as BRRIP while ``PSEL[c][9]`` is 1 and as
  SRRIP otherwise.

Draws. Each class has a 16-bit LFSR, ``0xACE1 ^ c`` after reset and after a
state reset. A draw steps it once: the new bit is ``r[15] ^ r[13] ^ r[12] ^
r[10]`` and ``r`` becomes ``{r[14:0], new}``. A BRRIP draw succeeds when the
low ``k`` bits of the new value are all zero, with ``k`` = 4, 5, 6 or 7 for
``EPSILON`` 0 to 3 (probability 1/16 to 1/128). A draw is made for every
insertion that uses BRRIP, and for every PDP access (below), and at no other
time.

PDP
~~~

PDP follows the policy specification (section on PDP). Each way holds a
remaining protecting distance (RPD) of 0 to 15 steps. Each class has a
protecting distance ``PD[c]`` of 1 to 64 accesses, 16 after reset. A line is
protected while its RPD is above 0. After the state reset that selects PDP
every way has RPD 0.

* On every completed read or write lookup of class c, one draw is made from
  the class's LFSR, with ``r`` the new value. If ``PD[c]`` is at most 16, or
  ``r[7:0] < 4096 / PD[c]`` (rounded down), each of the class's eligible ways
  with RPD above 0 loses one step. This happens before the lookup's own
  action, which sees the aged values.
* A hit, a merge into a reserved way, an allocation and a full write set the
  way's RPD to ``min(PD[c], 15)``.
* The victim is an invalid eligible way first, otherwise the lowest-index
  eligible way with RPD 0. When every eligible way is protected, the miss
  bypasses.

The protecting distance is learned per class from 32 sampled sets, the sets
with ``s[SET_W-6:0] == 0``. For each sampled set and class the slice keeps a
history: an 8-bit access count ``n`` and 16 slots, each holding a valid bit,
a 12-bit partial tag and the count at which it was written. The partial tag
of a line is its line address bits [SET_W+11:SET_W], the low 12 bits of the
tag. An access is a completed read or write lookup (trace kind 0 to 4) of
class c in a sampled set while ``CTRL.POLICY`` is PDP. Under the other
policies nothing is sampled, so histories, histograms, epoch counts and
``PD`` keep their reset values. An access is handled in three steps:

1. The count becomes ``n' = n + 1`` (modulo 256).
2. The valid slots whose partial tag equals the line's are searched. If one
   or more match, the one written last is taken, ``d = n' - n_slot``
   (modulo 256) is the reuse distance, bin ``d - 1`` of the class's 64-bin
   histogram is incremented, and the matching slot becomes invalid.
3. When ``n'`` is a multiple of 4, slot ``n'[5:2]`` is written with the
   line's partial tag and ``n'``, valid, whatever it held.

One access in four is thus sampled, and each sample stays visible for the
next 64 accesses of its class to that set, so every reuse distance from 1 to
64 is measured. For example, a class that loops over 12 lines of a sampled
set finds each sampled line again 12 accesses later, and adds to bin 11. A
different line with the same partial tag is counted as a reuse too. Classes
never share or displace each other's histories. Every history is cleared
(count 0, slots invalid) after reset and at every state reset, and the
upstream port stays closed until that is done. Histogram bins saturate at
65535.

Epochs are counted per class in the class's own sampled accesses,
``PDP_CFG.EPOCH`` of them. At the end of epoch k the class's histogram is
frozen and a new one starts. The smallest distance ``d`` for which the bins 1
to ``d`` together hold at least ``COVER/16`` of all reuses in the frozen
histogram becomes the class's PD right after the last sampled access of
epoch k + 1, so it steers the lookups that follow that access. A class with
no reuses in an epoch keeps its PD.

Errors
~~~~~~

Data words are protected by SECDED (72,64). The words are checked on every
data-array read, which is the read of a read hit, the line read of a partial
write hit, and the read of a dirty line on its way to the write-back buffer
(a victim or a clean). A data-array read that corrects a single-bit error
counts once in ``ECC_CORR``. One that finds an uncorrectable word counts once
in ``ECC_UNCORR``, even when it is a partial write whose bytes land in other
words. A read of a line with an uncorrectable word is answered SLVERR.

A fill answered SLVERR or DECERR by memory is not installed: every read
waiting for it gets SLVERR and every write merged into it gets SLVERR, and
``IRQ_STATUS.FILL_ERR`` is set. A fill of a poisoned line (see below) fails
in the same way, but it sets ``FILL_ERR`` and is kept in ``ERR_ADDR`` only if
memory has answered it with an error as well. A write-back of a whole line
answered with an error sets ``IRQ_STATUS.WB_ERR``. A bypassed write that
memory answers with an error only passes that response on in its B. It sets
no ``WB_ERR``, lists no line and is not kept in ``ERR_ADDR``.

While its VALID is 0, ``ERR_ADDR`` keeps the line of the first uncorrectable
data-array read, fill answered with an error, or whole-line write-back
answered with an error. Of several in one cycle, the uncorrectable read is
kept first, then the fill.

A dirty victim with an uncorrectable word is still written back (its read
counts in ``ECC_UNCORR``), and memory then stores the bad word under good
check bits. Its line is put into the poison table so that the bad data never
comes back as OKAY. The line of a write-back that memory answers with an
error goes into the table too, because memory now holds stale data. The table
holds 8 lines. A listed line is normally not in the cache, since it was just
evicted, so its next read or partial write misses, and its fill fails as
described above for a poisoned line. This holds from the eviction on. Until
the write-back's B the line sits in the write-back buffer, and a miss that
copies it from there fails in the same way. A maintenance clean (without
invalidate) of such a line leaves it valid in the cache, where its reads keep
getting SLVERR from the uncorrectable word until a full-line write replaces
it.

For example, a dirty line A is evicted while one of its words is
uncorrectable. The eviction completes normally, the write-back goes out, and
the lowest free table entry now holds A (read through ``POISON_IDX`` and
``POISON_ADDR_LO``/``HI``). A read of A misses, fetches A from memory and is
answered SLVERR, and so is every later read of A until the entry is removed.

An entry is removed when a write with all 64 strobes set completes on its
line as a hit, a full write or a bypass, because that write leaves good data
behind, or when software writes 1 to ``POISON_CLEAR`` with ``POISON_IDX``
selecting the entry. The entry reads as cleared from the second cycle after
the write's access phase, so a read right behind the write still shows it
valid. A line that is listed already is not added twice. If a line is
reported in the same cycle as its entry is cleared, the entry stays.
When all 8 entries are valid a further line is not listed. It is counted in
``POISON_LOST`` and ``IRQ_STATUS.POISON_LOST`` is set. Reads of a lost line
can return its bad data with OKAY, so software should treat ``POISON_LOST`` as
data loss. A new line takes the lowest free entry, and two lines reported in
one cycle take the two lowest.

Errors can be injected for test through ``ERR_INJECT``: the next line written
into the data array (by a write, a full write or a fill) stores word
``WORD`` with data bit 0 flipped (single) or data bits 0 and 1 flipped
(double). DOUBLE wins when both are set.

Maintenance
~~~~~~~~~~~

Software cleans or invalidates lines through ``MAINT_CMD``. ``OP`` is 1 for
clean, 2 for invalidate and 3 for clean and invalidate. With ``RANGE`` 0 the
command acts on the line in set ``MAINT_SETWAY.SET``, way
``MAINT_SETWAY.WAY``. With ``RANGE`` 1 it acts on ``MAINT_COUNT`` lines of
this slice, the line addresses ``L``, ``L + 1`` and so on, where ``L`` is
address bits [47:9] of ``{MAINT_ADDR_HI, MAINT_ADDR_LO}``. Writing
``MAINT_CMD`` with ``START`` set starts the command. ``START`` reads 1 and
``STATUS.MAINT_BUSY`` is 1 until it is done. A write of ``MAINT_CMD`` with
``START`` set while a command is running, or with ``OP`` 0, is refused with
PSLVERR, as is a range with ``MAINT_COUNT`` 0.

* Clean writes a valid dirty line back to memory and leaves it valid and
  clean.
* Invalidate makes a valid line invalid and discards its data, dirty or not.
* Clean and invalidate writes a dirty line back and makes the line invalid.
* A line that is not in the cache is left alone. A line whose fetch is in
  flight is handled once it has been installed.

A clean that writes a line back takes one of the ``WB_MAINT`` write-back
buffer entries kept for maintenance, never an entry of a class. While
maintenance holds all of them, the clean waits and its line is looked up
again later. Class traffic therefore never waits for a clean's write-backs,
and a clean never waits for a class's.

Maintenance lookups run alongside traffic and take one slot in eight while
requests compete for the pipeline. They change no replacement state and no
counter. A request that overlaps a command in time may see the line before
or after the command acts on it, and a write may make a cleaned line dirty
again.

The command is done when its last lookup has completed and every write-back
buffer entry that was valid at that moment, including those the command
created, has received its B. Memory then holds every line that was dirty in
the range when the command started and was not written again since. At that
point ``STATUS.MAINT_BUSY`` falls and ``IRQ_STATUS.MAINT_DONE`` is set.

Downstream port
---------------

=================  ==========================================================
Transaction        Form
=================  ==========================================================
Line fetch         AR with ARID = MSHR index (0 to 31), ARLEN 1, ARSIZE 5
                   (32 bytes), ARBURST INCR, ARCACHE 0b0011; beat 0 carries
                   bytes 0 to 31 of the line
Write-back         AW with AWID = buffer index (0 to 15), AWLEN 1, AWSIZE 5,
                   AWBURST INCR, AWCACHE 0b0011; two W beats with WSTRB, WLAST
                   on the second. A dirty victim has every strobe set, a
                   bypassed write has its own strobes.
=================  ==========================================================

At most 32 fetches and 16 write-backs are outstanding. Read data may return
in any order between IDs, and beats of different IDs may interleave. RREADY
and BREADY are high from the second cycle after reset on. For one line, a write-back is not issued while an
older write-back of that line has no B, and no fetch of a line is issued
while that line is in the write-back buffer.

Registers
---------

Registers are 32 bits wide at word addresses. Reads of undefined addresses
return zero with PSLVERR. Writes to undefined addresses and to read-only
registers are ignored and answered PSLVERR. PSTRB must be all ones on writes;
other strobes give PSLVERR and no write. Every access completes with PREADY
high in its access phase (no wait states). A read returns the register as it
stands in the setup phase of the access.

============  =================  ======  ==========  ============================
Offset        Name               Access  Reset       Fields
============  =================  ======  ==========  ============================
0x000         ID                 RO      0x41544301  Identification
0x004         CONFIG             RO      see text    [3:0] SET_W, [12:8] ways - 1,
                                                      [20:16] MSHRs - 1,
                                                      [27:24] classes - 1
0x008         CTRL               RW      0           [2:0] POLICY, [8] QUIESCE
0x00C         STATUS             RO      0           [0] READY, [1] IDLE,
                                                      [2] STATE_RESET, [3]
                                                      MAINT_BUSY
0x010         IRQ_STATUS         W1C     0           [0] MAINT_DONE, [1]
                                                      ECC_CORR, [2] ECC_UNCORR,
                                                      [3] FILL_ERR, [4] WB_ERR,
                                                      [5] POISON_LOST
0x014         IRQ_MASK           RW      0           same bits as IRQ_STATUS
0x018         EPSILON            RW      1           [1:0] 0: 1/16, 1: 1/32,
                                                      2: 1/64, 3: 1/128
0x01C         PDP_CFG            RW      see text    [3:0] COVER (sixteenths,
                                                      reset 14), [31:16] EPOCH
0x020         WB_CAP             RW      7           [4:0] write-back entries a
                                                      class may hold, 1 to 7
0x024         MAINT_CMD          RW      0           [1:0] OP, [4] RANGE,
                                                      [31] START (reads 1
                                                      while busy)
0x028         MAINT_SETWAY       RW      0           [15:0] set (bits above
                                                      SET_W - 1 are ignored),
                                                      [19:16] way
0x02C         MAINT_ADDR_LO      RW      0           [31:6] first line address
0x030         MAINT_ADDR_HI      RW      0           [15:0] address bits [47:32]
0x034         MAINT_COUNT        RW      0           lines in the range
0x038         WB_MAINT           RW      2           [4:0] write-back entries
                                                      kept for maintenance,
                                                      1 to 14
0x040         ECC_CORR           RW      0           data-array reads that
                                                      corrected a word (write
                                                      clears)
0x044         ECC_UNCORR         RW      0           data-array reads that found
                                                      an uncorrectable word
                                                      (write clears)
0x048         ERR_ADDR_LO        RO      0           [31:0] bits [31:0] of the
                                                      kept line's address
                                                      ``{laddr, slice_id, 6'b0}``
0x04C         ERR_ADDR_HI        RW      0           [15:0] bits [47:32] (read
                                                      only), [31] VALID (write
                                                      1 to clear)
0x054         POISON_LOST        RW      0           poisoned lines not listed
                                                      because the table was full
                                                      (write clears)
0x058         ERR_INJECT         RW      0           [0] SINGLE, [1] DOUBLE,
                                                      [6:4] WORD; SINGLE and
                                                      DOUBLE clear when used
0x060         POISON_IDX         RW      0           [2:0] poison table entry
                                                      shown in POISON_ADDR and
                                                      cleared by POISON_CLEAR
0x064         POISON_ADDR_LO     RO      0           [31:0] bits [31:0] of the
                                                      selected entry's line
                                                      address
                                                      ``{laddr, slice_id, 6'b0}``
0x068         POISON_ADDR_HI     RO      0           [15:0] bits [47:32], [31]
                                                      VALID
0x06C         POISON_CLEAR       WO      0           [0] write 1 to clear the
                                                      selected entry; reads zero
0x080 + 4c    PDP_PD[c]          RO      16          [6:0] protecting distance
                                                      of class c, 1 to 64
0x100 + 4c    WAY_MASK[c]        RW      0xFFFF      [15:0] ways class c may
                                                      allocate in
0x140 + 4c    MSHR_QUOTA[c]      RW      see text    [5:0] RESERVE (reset 1),
                                                      [13:8] MAX (reset 16)
0x180 + 4c    RD_QUOTA[c]        RW      see text    [6:0] RESERVE (reset 1),
                                                      [14:8] MAX (reset 64)
0x1C0 + 4c    WR_QUOTA[c]        RW      see text    [5:0] RESERVE (reset 1),
                                                      [13:8] MAX (reset 32)
0x200 + 16c   HIT[c]             RW      0           hits of class c
0x204 + 16c   MISS[c]            RW      0           misses of class c
0x208 + 16c   BYPASS[c]          RW      0           bypasses of class c
0x20C + 16c   EVICT[c]           RW      0           valid lines class c replaced
============  =================  ======  ==========  ============================

Notes on the registers:

* ``CONFIG`` reads 0x0F1F0F0A at full size and 0x0F1F0F07 in the 128 KiB
  build.
* ``STATUS.READY`` is set when the init sweep after reset has finished.
  ``STATUS.IDLE`` is set when no request is in the slice (trackers, pipeline,
  MSHRs and write-back buffer empty).
* Counters count lookups that complete, once each, and wrap at 2^32. They
  are exact once the slice is idle. Any
  write clears a counter. A hit counts in ``HIT``. Every other completed
  lookup of a read or write counts in ``MISS``, and a bypass also in
  ``BYPASS``. ``EVICT`` counts valid victims (clean or dirty).
* An event in the cycle of the write that clears it wins for ``IRQ_STATUS``
  and ``ERR_ADDR``, so the bit stays set and ``ERR_ADDR`` captures the error.
  A write to ``HIT``, ``MISS``, ``BYPASS``, ``EVICT``, ``ECC_CORR``,
  ``ECC_UNCORR`` or ``POISON_LOST`` in the cycle of an increment leaves 0,
  and the increment is lost.
* ``POISON_ADDR_LO`` and ``POISON_ADDR_HI`` read 0 while the selected entry
  is not valid. With ``ERR_ADDR_HI.VALID`` 0, bits [8:6] of ``ERR_ADDR_LO``
  read 0, and the other bits hold the last line kept (0 after reset).
* ``MSHR_QUOTA``: class c may take an MSHR while it holds fewer than MAX, and
  either fewer than RESERVE or there are more free MSHRs than the unused
  reserves of all classes together. A write that would make MAX zero, RESERVE
  larger than MAX, or the sum of all RESERVE fields larger than 31 is refused
  with PSLVERR and changes nothing.
* ``RD_QUOTA`` and ``WR_QUOTA`` follow the ``MSHR_QUOTA`` rules for the 64
  read and 32 write trackers: a write that would make MAX zero or larger
  than the tracker count, RESERVE larger than MAX, or the sum of all RESERVE
  fields larger than 63 (reads) or 31 (writes) is refused with PSLVERR and
  changes nothing. A new quota applies, and the room bits follow it, from
  the fourth cycle after the write's access phase. Requests presented in the
  three cycles before may be judged by either quota. In those cycles a room
  bit may also be low, and a request of its class wait in the holding
  buffer, although both quotas allow the class. A class that holds more
  trackers than a lowered MAX keeps them and takes no new one until it is
  below.
* The write-back buffer is split between the classes and maintenance.
  ``WB_MAINT`` entries are kept for maintenance write-backs, and the classes
  share the other ``16 - WB_MAINT``, each class holding at most ``WB_CAP``
  of them. A dirty victim or a bypassed write is charged to the class that
  caused it. A write of ``WB_CAP`` or ``WB_MAINT`` that would make either
  zero, or ``2 * WB_CAP + WB_MAINT`` larger than 16, is refused with
  PSLVERR, so two streaming classes and a clean together still leave every
  other class room. The reset values (7 and 2) are the largest cap that
  leaves maintenance two entries under that rule. A lowered limit takes no
  entries away; the entries drain as their Bs arrive.
* ``WAY_MASK`` may be zero: every miss of that class then bypasses. A new
  mask applies to lookups that complete more than 8 cycles after the APB
  write; lookups in between may use either mask.
* While ``CTRL.QUIESCE`` is set the upstream port accepts no new request
  (ARREADY and AWREADY stay low); the W beats of writes already accepted
  are still taken, requests already accepted complete, and ``STATUS.IDLE``
  rises once the slice is empty.
* ``CTRL.POLICY`` is 0 LRU, 1 SRRIP, 2 BRRIP, 3 DRRIP, 4 PDP. It may only
  change while ``CTRL.QUIESCE`` is set and ``STATUS.IDLE`` reads 1; any other
  write of a new value is refused with PSLVERR, as are values above 4 and
  policies not yet built. A change starts a state reset: every set's state
  row returns to its initial value, and ``PSEL``, ``PD``, histograms and
  LFSRs return to their reset values, while ``STATUS.STATE_RESET`` is 1.
  ``STATE_RESET`` falls when both the state sweep and the clear of the PDP
  sampler histories have finished. Tags and data are kept. A policy write
  during the init sweep, a state reset or the history clear is refused with
  PSLVERR.
* ``PDP_CFG.EPOCH`` is at least 1024; smaller values are refused with
  PSLVERR.
* ``PDP_CFG`` resets to 0x1000000E (EPOCH 4096, COVER 14).
* Fields of features that are not built yet read as written and have no
  effect. The README lists which features are built.

Lookup trace
------------

For verification the top level ``atc_slc`` carries the outcome of every
lookup as internal signals, valid in the cycle where ``s3_valid`` is high.
Testbenches may observe these by hierarchical reference; they are not ports.

====================  ==========================================================
Signal                Meaning
====================  ==========================================================
``s3_valid``          One lookup completes this cycle
``s3_op``             0 read, 1 write, 2 fill install, 3 maintenance, 4 init
``s3_cls``            Class
``s3_laddr``          Line address, bits [47:9]
``s3_kind``           0 hit, 1 allocate, 2 merge, 3 full write, 4 bypass,
                      5 waits and is looked up again (not a completion),
                      6 install, 7 other
``s3_way``            Way of a hit, an allocation, a full write or an install
``s3_evict``          The allocation or full write replaced a valid line
``s3_evict_dirty``    That line was dirty and is written back
``s3_evict_laddr``    The replaced line
``s3_inst_resp``      With kind 6, the fill's response: OKAY makes the line
                      valid in ``s3_way``, any other leaves the reserved way
                      invalid
====================  ==========================================================

Every fetch ends with an install (kind 6), also a fetch without a way after a
bypass, which changes no way, and a fetch that failed, which frees its
reserved way. Init and state rows are kind 7. A maintenance lookup (op 3) is
kind 7 when it has acted and kind 5 when its line waits for a fill and will
be looked up again. ``s3_laddr`` is the line in range mode and carries the
set in set/way mode. ``s3_evict`` and ``s3_evict_laddr`` name a line that
the lookup invalidated, and ``s3_evict_dirty`` a line that it wrote back.

Performance
-----------

An unloaded read hit takes at most 10 cycles from the AR handshake to the R
handshake with RREADY high (8 in this design). With all-hit reads from
several classes and no backpressure, one read is served per cycle.

Isolation. The tag pipeline serves one lookup a cycle. A class that streams
misses uses two lookup slots for each miss (the lookup and the install), so
at the sizing point of 30 MSHRs and 54 cycles of memory latency it asks for
about one slot every cycle on its own. The arbiter is round-robin over
classes and charges installs to their own class, so while two classes
compete each is granted at least every second slot, and maintenance takes at
most one in eight. The latency guarantee therefore holds for a protected
class that offers at most one read hit every three cycles on average, with
at least two and at most four cycles between its requests, presented
through the room bits, and with a read-tracker reserve that covers its reads
in flight (``RD_QUOTA.RESERVE`` of 8 in the tests): its 99th-percentile
latency from ARVALID to the R beat is at most 16 cycles, and its hit count equals its count when it runs
alone, in LRU, DRRIP and PDP modes, while one other class streams misses at
its full MSHR maximum (up to 30) or full-line write misses. A protected load
near one read every two cycles or above leaves too few slots for the
streamer's lookups and installs, and the protected queue then grows.
