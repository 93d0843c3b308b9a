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
victim. A park on a BIB entry is woken by that entry's free, a park on the
set by the retire of an entry that holds a way, and a park on the full BIB
by any BIB free. A retire or BIB free from the issue cycle to the S3 cycle
makes a park result re-issue the lookup. The victim is the lowest invalid way, else the lowest
way that is not busy (NRU is left out).

It checks that no line is in the filter and the BIB at once, that no
transaction is active on a line in the BIB, that a line is valid in one way
at most, that a busy way keeps its line, that a line has one active
transaction and its requests become active in arrival order, that every
parked entry still has a reason to wait, and that from every state all
requests can complete.

Reservation
^^^^^^^^^^^

The model has the single reservation of "Bounded waits". A request waits
from a lookup that ends parked on the set, on the full BIB or on the
reservation until one of its lookups ends active or parked on its line's BIB
entry. At the end of every cycle that began without a holder, the oldest
waiting request (entries enter the tracker in index order) becomes the
holder, so a release is followed by exactly one cycle without one. A parked
holder is made ready at once, and a lookup of it already in flight is
repeated if it ends parked. The holder gives the reservation up when a
lookup of its own ends active or parked on its line's BIB entry, and the
release makes every waiting request ready, or marks its lookup in flight for
a repeat.

Holder status is taken in S3. While the reservation is held, a lookup of
another request whose line is not in the BIB parks on the reservation. That
park is left only on the release or when the request becomes the holder,
and a retire or BIB free during its flight does not repeat it. The retires
and BIB frees that would wake a park on the set or on the full BIB wake only
the holder. A park on a BIB entry is woken by that entry's free as always.
With one set, both parts of the hold (a lookup that needs a BIB entry, and
any lookup of the holder's set) cover every other lookup.

Besides the checks above, the model checks that:

* every request parked on the set, the full BIB or the reservation waits,
  and a holder exists to wake it, so no request stays parked after a
  release,
* a holder parked on the set has an active way holder to wake it, and a
  holder parked on the full BIB finds it still full,
* the holder is never parked on its own reservation, it waits while it
  holds it, and a waiting request is a head that is not active,
* the holder finds a way at every lookup that starts after a transaction
  holding a way retired while it held the reservation, and
* the holder finds a free BIB entry, when its victim is valid, at every
  lookup that starts after a BIB entry was freed while it held the
  reservation.

The last two are the bounds that the specification claims, checked in S3.
Together with "every request can complete" (a Rumur liveness property: from
every reachable state a state in which every request has completed can be
reached), which is the model's deadlock check, they say that a holder is
served at its first lookup after its event and that nothing can wait for
ever. Rumur's own deadlock detection (``stuck``) never fires here, because
the clock rule is always enabled. The liveness property is not a fairness
proof: it says that completion stays reachable, not that every run gets
there, and the bound on a holder's wait comes from the two assertions.

The first form of the scheme, with one reservation for a BIB entry and one
for a way, failed in this model as rows H13 and H14 of the design review
describe, and its rules have been removed. Only the hit of H14 is kept, as
the switch ``HOLD_SET`` below.

Findings
^^^^^^^^

The specified scheme passes. One statement in "Bounded waits" does not hold,
though: that a holder's lookup cannot end waiting for its line in the BIB,
because the holder heads its line's queue (the second half of row H18). The
model reaches it in a one-way set that is empty at the start:

1. Entry 0 (ReadShared of line 0) allocates way 0. Entry 1 (ReadShared of
   line 0) waits behind it.
2. Entry 2 (ReadShared of line 1) finds the way busy and parks on the set.
   It becomes the holder at the end of that cycle.
3. Entry 0 retires. Entry 1, now the head of line 0, is issued and parks on
   the reservation.
4. Entry 2's lookup allocates way 0 and evicts line 0, which no transaction
   holds, to the BIB. The release wakes entry 1, which becomes the holder
   one cycle later.
5. Entry 1's lookup, issued in the cycle without a holder, takes its
   decision as the holder, finds line 0 in the BIB and releases the
   reservation.

Heading its queue keeps the holder's line in the filter only while it holds
the reservation, not while it waits for it, and a previous holder may evict
the line. The release on the line's BIB entry is therefore needed, and the
model has it. It lengthens no wait, because the request then waits for its
line and no longer for a resource. The specification should drop the claim.
We found this with an error at that release added for one run (about ten
seconds). It is not kept in the model, because the case is legal.

With the holder's wake-up at the assignment removed, or the repeat of its
lookup in flight, the model still passes. Every retire or BIB free during a
flight repeats the lookup anyway, and a holder parks only for a reason that
the next retire or free removes, so here both rules only shorten its wait.
Waking every parked request on each retire and free while the reservation
is held also passes. The rule of H16 is about throughput, which the model
does not measure.

Runs and figures
^^^^^^^^^^^^^^^^

At the default size (three requests, three lines, one or two ways, one BIB
entry) the model explores 300,553 states. In ``make model`` it took 35
seconds on two threads, about 13 of them for the exploration and the rest
for the liveness check, with the machine loaded about three times over
(load average 25 on 8 cores), and 31 seconds at a load average of about 10.
The two-reservation model explored 328,055 states at this size in 165
seconds under a similar load. The assignment now happens in a fixed cycle
instead of any of three, so the clock rule has one parameter less and the
state has no gap counters.

The whole of ``make model``, the four models with their builds, took 4
minutes 16 seconds at a load average of about 10, and 5 minutes 15 seconds
at about 25, which is past the five minutes. The limit in
``model/Makefile`` applies to each model, so that run still passed. The
message model of the home node takes the largest share (105 and 110
seconds), and this model about an eighth.

Two larger runs were made outside ``make model`` and stopped before they
finished. With three requests over four lines the exploration completed,
about 1.01 million states in under three minutes with every invariant and
both holder checks kept, but the liveness check proved about 400 states a
second and was stopped with a million to go. With four requests over three
lines, 2.83 million states had been explored with no error and about
400,000 were still queued when the run was stopped after six minutes. At
these sizes the invariants and holder checks therefore hold over what was
explored, and completion was not checked.

Constants that remove one rule each, and the failure each gives at the
default size in under ten seconds:

=====================  ====================================================
Constant set false     Failure
=====================  ====================================================
``VICTIM_COMPARE``     way 0 holds line 0, an allocation of line 1 evicts it
                       to the BIB, and a WriteBack of line 0 issued in the
                       next cycle becomes active while the BIB holds line 0
``REISSUE``            way 0 holds line 0, an allocation of line 1 evicts it
                       to the BIB, and a request of line 0 one cycle behind
                       parks on that BIB entry in the cycle in which the
                       entry is freed, so nothing wakes it
``FORWARD``            in an empty one-way set, a ReadShared of line 1 one
                       cycle behind a ReadShared of line 0 still sees way 0
                       invalid and takes it from the active transaction
``HOLD_SET``           H14: entry 1 holds the reservation of a one-way set
                       whose way entry 0 holds, entry 0 retires, and entry
                       2, the next request of entry 0's line, is issued one
                       cycle before the holder, hits and makes the way busy
                       again, so the holder finds no way after the retire
=====================  ====================================================

We also edited the model for single runs to see that each new check can
fail. Without the wake-up on the release, a parked request is found with no
holder after a release. With that invariant removed the model passes,
because each waiting request is woken when it becomes the holder, so in the
model the wake-up on the release only shortens waits. With neither that
wake-up nor the one at the assignment, and both invariants that catch them
removed, the liveness property fails. With no hold-back at all (the fault
of H8), the holder finds no way after a retire. When the holder is held back by its own reservation, it is
found parked on it. With ``REISSUE`` false and the two BIB invariants
removed, a holder is found parked on the set with no way holder left, and
with that invariant removed as well, parked on the full BIB while an entry
is free.

It leaves out more than one set, so the rule that a lookup of another set
waits only if it needs a BIB entry, and that other sets go on, are not
checked. It also leaves out classes, the BIB and tracker quotas and a
class's right to take a BIB entry (H12 and the lowered ``BIB_QUOTA.MAX``),
reset, NRU, and the decision table beyond the three kinds. The issue
arbiter is any ready head, so the model does not rely on the holder being
issued first.

With a one-entry BIB the case of H3 in which the late request allocates
parks on the full BIB instead. It is the request that does not allocate
(ReadOnce, WriteUnique, WriteBack, Evict) that goes wrong without the
compare, so the compare must apply to every opcode.

Home node results
~~~~~~~~~~~~~~~~~

Both models pass, the pipeline model with the single reservation as the
specification states it (see Findings above for the one claim it refutes).
With completions sent before the snoop responses (H2), the messages model fails on single writer or many readers. It found one
case that the requester rules do not cover. A node holds line X in M,
evicts it, and sends WriteBack X. It then misses on X again and sends
ReadShared X, which reaches the home node first. The filter still has X
unique at that node, so the ReadShared reads the slice and returns the old
value in state E. The model therefore lets a node send no request for a line
while its own WriteBack or Evict of that line is outstanding (``WAIT_FOR_WB``;
set false, it fails on a stale slice read in under a second). The
specification must state this rule, or that the requests of one node reach
the home node in the order they were sent.
