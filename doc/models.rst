Protocol models
===============

Two small Murphi models check the ordering and replay rules of the slice
before and alongside the RTL. ``make model`` builds each with Rumur and runs
it to completion, and fails on any error, deadlock or a run past five
minutes. They are not part of CI.

Message model
-------------

``model/slc_messages.m`` follows requests, MSHRs, the write-back buffer and
memory for one set of one way, two lines of two bytes, two MSHRs, one
write-back buffer entry and two outstanding requests from two IDs, four
requests in all. Every lookup is atomic, as S3 is. Memory reads its image when
it accepts a fetch and answers later, and it applies a write-back when it
accepts it and answers B later, so fills and write-backs overlap in every
order. A request that finds its resource busy is held until an MSHR or a
buffer entry frees, as the front end does.

It checks that every read returns, for each byte, a value that byte held
while the read was outstanding, that responses with one ID leave in
acceptance order, that a valid line always holds the latest value, that a
line is never valid and pending at once or pending twice, that no fetch is
issued while its line sits in the write-back buffer, and that every request
completes. It explores about 4.5 million states in under a minute.

It leaves out errors, ECC, class quotas, maintenance and more than one set.
With three outstanding requests it ran past five minutes, so it was cut to
two. Because it has no class quotas, it also leaves out the replay queue's
limit rules (the limit part, a waiting miss's claims on both an MSHR and a
buffer entry, and four entries a class). Those are checked by the replay
checker's assertions in every top-level test and by the directed replay
tests, not by a model.

Pipeline model
--------------

``model/slc_pipeline.m`` follows the tag pipeline cycle by cycle for one set
of two ways, three lines and two MSHRs: S1 reads the tag row from a RAM that
returns old data on a same-cycle write, S2 forwards the row written in the
previous cycle and searches the MSHR CAM, and S3 corrects the row, the CAM
hit and the pending mask for the operation one ahead. Reads and installs
enter in any order, fills and MSHR retirement happen at any time.

In every S3 it compares the outcome and way taken from the forwarded view
with the outcome taken from the true tag row and MSHR table, and it checks
that a line is valid in at most one way, pending in at most one MSHR and
never both, that a reserved way holds no valid line and is never a victim,
and that two MSHRs never reserve one way. It explores about 1.7 million
states.

It leaves out writes, the write-back buffer CAM, replacement beyond two-way
LRU and forwarding between different sets (the sets are equal in every
case here).

Results and decisions
---------------------

Both models pass. With the S2 forward, the S3 allocation correction or the
S3 install correction removed, the pipeline model fails within seconds. With
the write-back buffer hold removed, or with fill beats allowed to overwrite
merged bytes, the message model fails. Writing the models settled two rules
that the specification now states: a read that waits on an MSHR is answered
only after the install has passed S3, and a fetch is never issued while its
line is in the write-back buffer.

Home node models
----------------

Two more models check the home node's coherence rules, written before the
tracker and S3 RTL. They are run by the same ``make model``. Their figures
are for two threads, the default of ``THREADS`` in ``model/Makefile``,
which all four models use.

Messages
~~~~~~~~

``model/hn_messages.m`` follows two caching nodes, one non-caching node and
the home node for two lines that share a filter set of one way, so that an
allocation of one line evicts the other to the BIB (one entry). Each caching
node has a one-line cache, a fill buffer and a one-entry write-back buffer,
and has at most one other request outstanding. Requests, snoops, snoop
responses, completions and CompAck travel on channels that keep no order
among messages, so every message can overtake every other. The slice is a
memory of one value per line. A value is a number from 0 to 2, and every
store, including a WriteUnique, writes the line's latest value plus one.

The home node side follows the decision table: per-line queues in arrival
order, completions only after every snoop response, WriteUnique's write
after the responses, the BIB blocking its line until its responses and its
dirty write are in, and retire after the completion, every slice access and
any CompAck. The nodes send all seven requests (the non-caching node only
ReadOnce and WriteUnique), drop clean lines silently, install a fill only
when the cache way is free (which may need a WriteBack or Evict first), send
CompAck when the completion arrives, and answer snoops from the cache, the
fill buffer or the write-back buffer as the requester rules say.

A message that its receiver does not expect stops the run with an error:
a snoop response from a node that was not snooped, dirty data for a line the
filter had Shared, a second dirty response, an unexpected CompAck, or a
completion that does not fit the request. The model also checks:

* single writer or many readers over caches, fill buffers and write-back
  buffers,
* every copy holds the line's latest store, and every slice read returns it,
* a ReadOnce returns a value the line held while the ReadOnce was outstanding,
* the filter has a presence bit for every node that holds the line, unless a
  snoop to that node is still on its way, and a unique copy is the filter's
  unique owner,
* no deadlock, and from every state the run can reach a state where every
  request has completed (a liveness property).

A write-back buffer copy counts as held only until the home node has looked
its WriteBack or Evict up. After that the node is out of the filter, and the
copy only waits for the Comp.

Because every line has a single home node access in flight at a time, the
slice serves a read or a write at once, and the home node's own steps
(slice access, completion, retire, BIB free) are taken as soon as they can
be. Nothing outside sees them except through a message or a later lookup,
and the channels already delay every message by any amount.

The run is bounded at four requests (WriteBacks and Evicts included) and two
stores per line. It explores 2,380,208 states in about 100 seconds. It leaves
out errors, byte strobes (a WriteUnique writes the whole line, so the merge
of dirty data under its strobes is not checked), classes and tracker limits,
and therefore the hang of H4, which needs a tracker maximum.

Filter pipeline
~~~~~~~~~~~~~~~

``model/hn_pipeline.m`` follows the tracker's line queues, the issue of
heads, S1 to S3, the BIB and the parks cycle by cycle for one set of one or
two ways (chosen by the start state), three lines and a one-entry BIB. Three
requests arrive, at most one a cycle, each with any line and one of three
kinds: one that allocates on a miss (ReadShared, ReadUnique, Upgrade), one
that frees the entry on a hit (WriteUnique, WriteBack, Evict) and one that
leaves it (ReadOnce). A filter way holds only a valid bit and a line. In any
cycle an active entry may retire, a BIB entry may free, and any ready head
may be issued, which stands for every outcome of the class round-robin.

The model has only the stalls and bypasses of the microarchitecture: S1
reads the RAM before S3's write in the same cycle and takes S3's row by
forwarding, S2 matches the registered BIB and forms the busy-way mask with
S3's way of the same cycle, and S3 compares its line with the previous S3's
victim. Parks on a BIB entry, the set and a full BIB are woken by that
entry's free, the retire of an entry that holds a way, and any BIB free. A
retire or BIB free from the issue cycle to the S3 cycle makes a park result
re-issue the lookup. The victim is the lowest invalid way, else the lowest
way that is not busy (NRU is left out).

It checks that no line is in the filter and the BIB at once, that no
transaction is active on a line in the BIB, that a line is valid in one way
at most, that a busy way keeps its line, that a line has one active
transaction and its requests become active in arrival order, that every
parked entry still has a reason to wait, and that from every state all
requests can complete.

Reservations
^^^^^^^^^^^^

The model also has the two reservations of "Bounded waits". A request waits
for a BIB entry from a lookup that ends with it parked on the full BIB, or
held back by the BIB reservation, and for a way from a lookup that ends with
it parked on the set, or held back by the way reservation, until one of its
lookups ends active or parked on its line's BIB entry. A free reservation
goes to the oldest waiting request (entries enter the tracker in index
order) in the cycle it becomes free or up to ``RESV_GAP`` (2) cycles later,
chosen freely (in one cycle for both when both wait), and a parked holder is
then made ready to issue. The holder keeps it through a park for the other
resource and gives it up when a lookup ends active or parked on a BIB
entry. While the BIB reservation is
held, another request takes a BIB entry only when two are free, so with the
model's one entry never, and the holder takes one when one is free. While
the way reservation is held, another request that would allocate in the set
waits as if every way were busy. A request held back by a reservation parks
on the set or the full BIB as before, and is woken by a retire or a BIB
free, or by getting the reservation itself.

Besides the rules above, the model checks that a reservation is held only
by a request that waits for its resource, that a waiting request is a head
that is not active, that a free reservation with requests waiting is
assigned within ``RESV_GAP`` cycles, that a parked entry has a wake-up to
come (a way holder's retire or a BIB free, or else the reservation), and two
properties of the holders, checked in S3:

* the holder of the way reservation finds a way at every lookup that starts
  after a transaction holding a way of its set has retired while it held the
  reservation, and
* the holder of the BIB reservation finds a BIB entry at every lookup that
  starts after a BIB entry was freed while it held the reservation.

These are the bounds that the specification claims. Together with "every
request can complete" (a Rumur liveness property: from every reachable
state a state in which every request has completed can be reached), which
is the model's deadlock check, they say that a holder is served at its
first lookup after its event and that nothing can wait for ever. Rumur's
own deadlock detection (``stuck``) never fires here, because the clock rule
is always enabled. The liveness property is not a fairness proof: it says
that completion stays reachable, not that every run gets there, and the
bound on a holder's wait comes from the two assertions.

Findings
^^^^^^^^

The reservation rules as the specification states them fail in two ways.
The model therefore has two more rules, on by default, which the
specification does not have yet:

* ``HOLD_HITS``. While the way reservation of a set is held, a lookup of
  another request that would make a way of the set busy by a hit (every
  opcode but WriteUnique, WriteBack and Evict, whose hit frees the entry)
  waits too, parked on the set, as a held-back allocation does.
* ``ONE_HOLDER``. The two reservations have one holder: the oldest request
  that waits for a BIB entry or for a way gets both.

Without ``HOLD_HITS`` (three requests, the default size, about a minute):
a one-way set, empty at the start. Entry 0 (ReadShared of line 0) allocates
way 0. Entry 1 (ReadShared of line 1) finds the way busy, parks on the set
and gets the way reservation. Entry 2 (ReadShared of line 0) waits behind
entry 0. Entry 0 retires, which wakes entry 1 and makes entry 2 the head of
line 0. Entry 2 is issued one cycle before entry 1, hits line 0 and makes
way 0 busy again, and entry 1's lookup, which started after the retire,
parks on the set once more. With a stream of requests to the lines of the
set (a hot line read by many nodes in turn) this repeats, so the holder's
wait has no bound, although it holds the reservation. Only allocations are
held back, and every hit takes the way that a retire freed before the
holder can.

Without ``ONE_HOLDER`` (the run of ``SCENARIO``, below): a one-way set in
which way 0 holds line 0, and four requests. Entry 0 allocates line 1 and
evicts line 0 to the BIB. Entry 2 (ReadOnce of line 1) waits behind it, and
entry 1 (ReadShared of line 2) and entry 3 (ReadShared of line 3) are
issued. Entry 0 retires. Entry 3 finds the BIB full and waits for a BIB
entry; entry 2 hits line 1 and makes the way busy; entry 1 finds the way
busy and waits for a way. The BIB reservation goes to entry 3 and the way
reservation to entry 1. Entry 2 retires and the BIB entry is freed in the
same cycle. Entry 1 then finds the way free but needs a BIB entry, and as it
does not hold the BIB reservation it needs two free, and parks on the full
BIB keeping the way reservation. Entry 3 is held back by entry 1's way
reservation and parks on the set keeping the BIB reservation. The BIB is
empty and no transaction holds a way, so neither is ever woken: a deadlock
(the liveness property fails). With a sixteen-entry BIB the way holder goes
on once two entries are free at one of its lookups, but its wait is then
bounded only by the BIB traffic of other requests, which the two-free rule
does not hold back from it, and the BIB holder waits on it throughout. The
specification's "it may then wait for a BIB entry, holding both
reservations" assumes that the way holder gets the BIB reservation, which
another request of its set may hold.

With both rules the model passes at the default size and the scenario
passes. ``HOLD_HITS`` costs little: when the holder parks, every way of its
set is busy, so the only hits it holds back are those of the next request of
a line whose transaction has just retired, and they wait for the next
retire of a way holder in the set, or for the reservation themselves.
``ONE_HOLDER`` holds back the set of a request that waits only for a BIB
entry. The specification must state rules to this effect, or others that
pass the model.

Runs and figures
^^^^^^^^^^^^^^^^

At the default size (three requests, three lines, one or two ways, one BIB
entry) the model explores 328,055 states. ``make model`` ran it in 165
seconds on two threads on a machine loaded about three times over (load
average 25 on 8 cores), of which the exploration took about a third and the
liveness check the rest; on an idle machine it takes about a minute and a
half. Before the reservations it explored 441,859 states in about a minute.
It now also forgets the line and kind of a retired entry, which merges
states, and takes an arrival as one rule parameter of ten values instead of
three parameters of eighteen combinations, which keeps the guards evaluated
per state to about what they were despite the new parameter for the
assignment.

``SCENARIO`` (set it true with ENTRIES 4 and LINES 4) runs only the four
requests of the deadlock above, in every timing, in a one-way set: 33,453
states in about 15 seconds with both rules, and the deadlock in about 30
seconds without ``ONE_HOLDER``. Two larger runs outside ``make model``:
three requests over four lines passes completely (1,180,118 states, 15
minutes on the loaded machine, liveness included), and four requests over
three lines explores 6.76 million states in 29 minutes with every invariant
and both holder checks kept, but its liveness check proves about 30 states a
second and was stopped, so for four requests only the scenario shows that
every request can complete.

Constants that remove one rule each, and the failure each gives (at the
default size in about 20 seconds for the first three and one to one and a
half minutes for the next three; the last with ``SCENARIO`` in about half a
minute):

=====================  ====================================================
Constant set false     Failure
=====================  ====================================================
``VICTIM_COMPARE``     way 0 holds line 0, an allocation of line 1 evicts it
                       to the BIB, and a WriteBack of line 0 issued in the
                       next cycle becomes active while the BIB holds line 0
``REISSUE``            way 0 holds line 0, an allocation of line 1 evicts it
                       to the BIB, and a request of line 0 one cycle behind
                       parks on that BIB entry in the cycle in which the
                       entry is freed, so nothing wakes it (the park on the
                       set with no way holder left, which the model found
                       first before, is the same fault)
``FORWARD``            a WriteBack of line 0 frees way 0 in S3, and an
                       allocation of line 1 one cycle behind it still sees
                       line 0 there and evicts it to the BIB while the
                       WriteBack is active
``HOLD_HITS``          the hit that takes the freed way before the way
                       holder, as above
``HOLD_ALLOC``         with ``ONE_HOLDER`` false: entry 1 holds the way
                       reservation of a one-way set, and an allocation of
                       entry 2 that was in flight at the retire takes the
                       way first and evicts its line to the BIB
``BIB_TWO_FREE``       with ``ONE_HOLDER`` false: entry 2 holds the BIB
                       reservation, the BIB entry is freed, and entry 1,
                       whose line that entry held, misses and takes the one
                       free entry before entry 2's next lookup
``ONE_HOLDER``         the deadlock above, with ``SCENARIO``
=====================  ====================================================

With ``ONE_HOLDER`` true, ``HOLD_ALLOC`` and ``BIB_TWO_FREE`` each cover for
the other in a one-set model (the holder holds both, and a request that
would take the freed way or BIB entry needs the other one too), so each
fails only with ``ONE_HOLDER`` false.

With a one-entry BIB the case of H3 in which the late request allocates
parks on the full BIB instead. It is the request that does not allocate
(ReadOnce, WriteUnique, WriteBack, Evict) that goes wrong without the
compare, so the compare must apply to every opcode.

It leaves out more than one set (so a reservation's "other sets are not
affected" and the two reservations of requests in different sets are not
checked), classes, the BIB and tracker quotas and the class's right to take
a BIB entry, NRU, and the decision table beyond the three kinds. With one
BIB entry the two-free rule means that no other request takes an entry
while the BIB reservation is held. The issue arbiter is any ready head, so
the model does not rely on the holder being issued first.

Home node results
~~~~~~~~~~~~~~~~~

Both models pass, the pipeline model with the two rules that its findings
add to the reservations (see Findings above). With completions sent before
the snoop responses (H2),
the messages model fails on single writer or many readers. It found one
case that the requester rules do not cover. A node holds line X in M,
evicts it, and sends WriteBack X. It then misses on X again and sends
ReadShared X, which reaches the home node first. The filter still has X
unique at that node, so the ReadShared reads the slice and returns the old
value in state E. The model therefore lets a node send no request for a line
while its own WriteBack or Evict of that line is outstanding (``WAIT_FOR_WB``;
set false, it fails on a stale slice read in under a second). The
specification must state this rule, or that the requests of one node reach
the home node in the order they were sent.
