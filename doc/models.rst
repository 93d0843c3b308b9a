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
requests can complete. It explores 441,859 states in about a minute.

Three constants remove one rule each, and every one of them makes the model
fail in seconds:

=====================  ====================================================
Constant set false     Failure
=====================  ====================================================
``VICTIM_COMPARE``     way 0 holds line 0, an allocation of line 1 evicts it
                       to the BIB, and a WriteBack of line 0 issued in the
                       next cycle becomes active while the BIB holds line 0
``REISSUE``            a one-way set, and the entry that holds its way
                       retires in the cycle in which an allocation for
                       another line is in S3, which parks on the set with
                       no way holder left to wake it
``FORWARD``            a WriteBack of line 0 frees way 0 in S3, and an
                       allocation of line 1 one cycle behind it still sees
                       line 0 there and evicts it to the BIB while the
                       WriteBack is active
=====================  ====================================================

With a one-entry BIB the case of H3 in which the late request allocates
parks on the full BIB instead. It is the request that does not allocate
(ReadOnce, WriteUnique, WriteBack, Evict) that goes wrong without the
compare, so the compare must apply to every opcode.

Home node results
~~~~~~~~~~~~~~~~~

Both models pass. With completions sent before the snoop responses (H2),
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
