Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second reading of the
plan added five cases. Each row gives the failing case, its severity, the fix
now in the design (or the reason for none) and the test or run that covers
it. A test named here that does not exist yet says so.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Single-ID read stream, class maximum 4, write-back buffer full. The
       oldest read waits for a buffer entry while four younger reads hold the
       class's MSHRs, which were only freed once their reads were sent.
     - Hang
     - Waiting reads are copied into their own reorder-buffer slots and the
       MSHR frees after its install and the copies, never waiting on
       response order.
     - Directed test ``rv1_single_id_quota``; random
       ``random_multi.few_ids``, ``random_multi.single_id`` and
       ``random_multi.room_single_id`` (one ID, MSHR maximum 1, buffer cap 1,
       memory holding B)
   * - 2
     - Two partial-write hits to one line in consecutive cycles: the second
       merges onto the old line and erases the first write's bytes. Same for
       a victim read behind a partial write.
     - Data corruption
     - The merged D4 line is forwarded into younger operations on the same
       set and way in D1 to D3, and every array write is queued from D4 in
       S3 order.
     - Data unit testbench (back-to-back partial writes at distances 1 to
       3); directed top-level test ``rv2_partial_burst``
   * - 3
     - Back-to-back partial-write hits to one bank fill the data write
       queue with six writers still in flight.
     - Data loss
     - Writers are issued only against queue credits that count every writer
       between issue and D4, and a full queue leaves an issue slot empty.
     - Queue-overflow assertion in the data unit checker; directed test
       ``rv3_bank_writes``
   * - 4
     - PDP ageing drew from an LFSR that stepped only on BRRIP insertions, so
       in PDP mode it never moved.
     - Wrong policy
     - The class LFSR steps on every draw, BRRIP insertion or PDP access.
     - Learning unit testbench; ``policy_exact.pdp`` (model-exact);
       ``pdp_loop.lines12``, ``.lines24`` and ``.lines40`` (learned PD read
       through ``PDP_PD`` and every steady-state lookup against the model)
   * - 5
     - Two accesses to one sampled set in consecutive cycles lose a
       read-modify-write, and a neighbour's accesses ended a class's epoch.
     - Wrong learning, broken isolation
     - Sampler and histogram are two-port RAMs with forwarding, epochs are
       per class, the histogram is double-buffered, and a PD applies from
       the end of the following epoch.
     - Learning unit testbench (back-to-back sampled accesses); ``pdp_b2b``
       (at least 500 same-class and two-class pairs of lookups of one
       sampled set in consecutive cycles, against the model);
       ``isolation.pdp_light``
   * - 6
     - A dirty line with an uncorrectable word is written back with fresh
       ECC, and a later read returns wrong data with OKAY. A write-back with
       an error response leaves stale memory the same way.
     - Silent corruption
     - An 8-entry poison table answers every read of a poisoned line with
       SLVERR until a full-line write or software clears it.
     - MSHR unit testbench (poison rules); ``errors`` (injected errors);
       ``poison_evict``, ``poison_wb_error``, ``poison_table_full``,
       ``poison_clean``
   * - 7
     - A clean reports done while a dirty line's write-back still waits for
       its B, and a reset then loses the write.
     - Lost data
     - Maintenance done waits for every write-back buffer entry valid when
       the command's last lookup completes (a stronger form of the fix,
       from second-review case 4).
     - ``maint_done_wb``
   * - 8
     - A class with maximum 0, or reserves adding to 32, can never allocate
       and pins the replay queue, so other classes hang.
     - Hang
     - Such quota writes are refused with PSLVERR, and a held class is
       released when its own MSHR or buffer count drops.
     - ``regs`` test (refused quota writes); ``replay_class_held`` (a class
       at MSHR maximum 1 with the limit half of the replay queue full is held
       while another class's hits and misses complete);
       ``rv1_single_id_quota`` and ``random_multi.tight_quota``
   * - 9
     - Back-to-back reads of lines in the write-back buffer starve W beats,
       and hit counts depend on how long an entry stays.
     - Starvation, broken isolation
     - A lookup that finds its line in a whole write-back buffer entry is a
       miss, filled by copying that entry into its MSHR. W beats and copies
       share the buffer's read port round-robin.
     - ``wbb_copy_poll`` (polling reads while memory holds B, every outcome
       predicted by the model, no fetch of the line); ``corner_wbb_read``;
       ``lru_exact`` (evicted dirty lines read back)
   * - 10
     - At the sizing point a streaming class's lookups and installs fill the
       pipeline, and with installs granted first a protected class's hit
       latency reached 17 cycles at the 99th percentile.
     - Missed isolation target
     - Installs are charged to their own class's round-robin turn.
     - ``isolation.*_light`` pass (p99 9 to 11 cycles). At a protected load
       of 0.67 lookups a cycle the target is missed (``isolation.*``, listed
       in the known issues)
   * - 11
     - A neighbour's full-line write misses with dirty victims take all 16
       write-back entries, and a protected class's miss with a dirty victim
       then holds its whole class.
     - Broken isolation
     - A per-class write-back buffer cap (``WB_CAP``, default 8).
     - Write-back buffer checker (cap); ``isolation.*_writes_light`` (full-line
       write streamer, protected class through the room bits)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - 1
     - A miss on a line that sits in both a full and a later partial
       write-back entry is filled from the full one and loses the partial
       write.
     - Data corruption
     - A lookup copies only from the newest entry of its line, and only
       when that entry holds the whole line. Behind a bypassed write's entry
       it waits for that entry's B.
     - Message model (a fetch while the line is buffered is an error);
       ``second_review_wbb_pair`` covers the three orders of eviction,
       bypassed write and read: the read copies when the dirty victim is
       newest and waits for B behind the bypassed write.
   * - 2
     - A bypass MSHR freed outside S3 is matched in S2 by a younger read,
       which then waits on a freed or reused entry.
     - Hang or wrong data
     - Every MSHR, also a bypass or failed one, leaves the CAM only through
       its install in S3, and S3 corrects the younger operation's match.
       With copies from the write-back buffer the same case arises for a
       buffer entry: an entry is freed only after its B, with no copy
       outstanding and no lookup in S2 or S3 that missed in the tags and
       matched it, and its release shows in the cycle it leaves the CAM.
     - Pipeline model (install correction); MSHR unit testbench; buffer
       checker assertions and the buffer proof (``formal.wbb.prove``, copy
       and release rules); ``wbb_copy_poll``, ``second_review_wbb_pair`` and
       ``random_multi.room*`` (copies under small caps with memory holding
       B)
   * - 3
     - Two partial writes three cycles apart: the first is being queued from
       D4 while the second looks up the queue in D1, misses it, and merges
       onto the old line.
     - Data corruption
     - Fixed: the D4 line of every write is forwarded into D1 as well as D2
       and D3, and every write is queued from D4 in S3 order.
     - Data unit testbench (distance 3); ``second_review_partial3``
   * - 4
     - A line evicted into the write-back buffer during a range clean is
       neither valid at the command start nor caused by the command, so done
       is reported before memory holds it.
     - Stale memory seen by software
     - Fixed: done waits for the B of every write-back entry valid when the
       command's last lookup completes.
     - ``maint_done_wb``
   * - 5
     - A streaming class fills all 64 read trackers, and another class's hits
       wait outside the slice behind ARREADY.
     - Broken isolation at the port
     - Per-class read and write tracker quotas with reserves, and the room
       outputs ``s_axi_arroom`` and ``s_axi_awroom``.
     - ``room_hits_beside_misses`` (a class at MSHR maximum 8 keeps missing,
       another class's hits are accepted in the cycle they are presented);
       ``room_tracker_quota``; ``regs_limits``

Review of the tracker, sampler, maintenance and buffer changes
--------------------------------------------------------------

The per-class tracker reserves, the room outputs, the deeper sampler, the
maintenance partition of the write-back buffer and the copy rule were read
again with the requirements by a reviewer who had no part in them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - A cleaned line that stays valid is read every cycle after its buffer
       entry has its B. Each read matches the entry in S2, so the entry never
       frees, and at a cap of 1 or 2 the next clean or the class's dirty
       evictions wait for ever.
     - Hang at small caps
     - Only a request that misses in the tags and matches the entry holds
       it. Hits ignore the entry.
     - ``wbb_clean_cap1`` (``WB_CAP`` and ``WB_MAINT`` at 1, the cleaned line
       read back to back, a second clean and a dirty eviction of the reading
       class must complete)
   * - 13
     - A class at buffer cap 1 has its only entry released in the cycle its
       next miss with a dirty victim is in S3. The miss still sees the cap
       and parks after the release event has passed.
     - Hang
     - S3 counts a release of the same cycle as free, or the wake-up is a
       level checked every cycle.
     - ``replay_release_park`` and ``replay_release_park.room_ignored``
       (buffer cap 1 and MSHR maximum 1, short random memory latencies, the
       test counts parks within a cycle of a write-back B, and the cycle
       watchdog is cut to 3000 cycles)
   * - 14
     - The 512 sampler histories were cleared only by the set sweep, 128
       cycles in the 128 KiB build, and not at a mode change, so stale
       entries added false reuses.
     - Wrong policy
     - The histories are cleared by their own counter after reset and at
       every state reset, and the ports wait for it.
     - ``policy_exact.pdp`` in the 128 KiB build from random initial state;
       ``pdp_switch`` (model-exact PDP right after a switch from LRU, with
       lines of the old mode that would add false reuses); learning unit
       testbench (reset in the middle of PDP traffic)
   * - 15
     - A class at its cap of 8 and a large clean holding 8 entries fill the
       buffer, and a third class's dirty-victim misses all park.
     - Broken isolation
     - A maintenance partition (``WB_MAINT``) that classes cannot use, and
       ``2 * WB_CAP + WB_MAINT`` above 16 is refused with PSLVERR.
     - ``regs_limits`` (refused and accepted splits); ``maint_partition``
       (class 0 and another class stream dirty evictions during a range
       clean and keep at least 7/8 of their rate without it, and the clean
       completes)
   * - 16
     - Accepting a request only when its own class has room makes ARREADY a
       function of ARUSER in the same cycle.
     - Protocol violation, timing
     - A two-entry holding buffer per address channel with registered
       READY. A request leaves it when its class has room and may pass an
       older one of another class unless both carry the same ID.
     - ``room_ready_registered`` (requests change between edges and READY
       and room must not); a check in every test that READY and room change
       only at clock edges; ``room_ignored`` (the stall of a requester that
       ignores the room bits)

Review of the replay queue limits
---------------------------------

A request that already waits and then meets its class limit while four
entries wait on limits was settled in the specification, and the rule was
read by a reviewer who had no part in it. The fix of its first finding was
read again by a second reviewer, who found the last two rows in rules that
were older than the change.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Class A at MSHR maximum 1. Its read of X waits for a partial buffer
       entry, then meets the limit with four limit entries of class A taken,
       and waits uncounted for room. When A's MSHR frees, either the four
       younger entries take it first (the oldest-first rule broken) or, if
       the uncounted entry blocks them, nothing moves again.
     - Hang or broken order
     - The uncounted reason is gone. The read re-parks with its limit
       reason and is counted, so the limit part can hold up to eight, and
       new limit parks wait until it holds fewer than four.
     - ``replay_room_mshr`` (the freed MSHR must go to the waiting read, not
       to a newer miss of its class), ``replay_room_mshr.limit_first``,
       ``replay_room_wb_cap`` and ``replay_room_wb_cap.limit_first``
   * - 18
     - With the uncounted reason, the park rule for new requests and the
       class release did not say that they wait for it, so a held class
       could take the limit entry that the waiting request needed.
     - Unclear specification
     - Gone with row 17.
     - The assertion that a new limit park is taken only with fewer than
       four limit entries, in every test
   * - 19
     - A class at its MSHR maximum and its buffer cap copies data. A read
       with a dirty victim parks for an MSHR, replays and parks for a buffer
       entry, and meanwhile a younger clean-victim read takes the MSHR; then
       the other way round, for as long as the class streams.
     - Starvation
     - A limit park records both needs (an MSHR, a buffer entry). The
       younger requests of the class are blocked from each resource that an
       older entry needs, and an entry wakes only when every resource it
       needs is free for its class.
     - ``replay_dual_claim`` (the read is answered within a bound derived
       from the class's open requests); ``rv1_single_id_quota``; the replay
       checker's claim and ready assertions in every test
   * - 20
     - A class at MSHR maximum 2 sends two reads to each line and fills all
       eight entries, so another class's read that must wait goes back to
       its queue, and that class's later hits wait a memory latency.
     - Broken isolation
     - One class holds at most four entries. A new park of a class that
       holds four goes back to its class queue.
     - ``replay_class_share`` (four parked reads of the other class, whose
       hits stay within 16 cycles), ``replay_class_share.one_waiter``

Home node
---------

The plan of the snoop-filter home node was read with the requirements by a
reviewer who had no part in it. All five findings were accepted and the
design carries each fix. The rows are numbered H1 to H5 to keep them apart
from the slice's rows. The models are ``model/hn_messages.m`` (the message
model) and ``model/hn_pipeline.m`` (the pipeline model), run by ``make
model``.

Rows H6 to H18 came later. Once the specification and the unit boundaries
were written, a second reviewer with no part in them worked cases through
them (H6 to H9). H10 was found by the reference model when the units first
ran together, and H11 by the message model. H12 to H18 come from a reviewer
who read only the specification with the first form of the bounded-wait
scheme, which had two reservations (one for a BIB entry and one for a way)
and held back only the lookups that would take the reserved resource. The
scheme was changed to the single reservation before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - B's ReadShared X is active, C's ReadShared X waits behind it and D's
       ReadUnique X behind C. When B retires, C looks up again, matches D as
       the youngest entry of X and waits behind it, while D waits for C.
       Separately, the class round-robin could issue two requests to one
       line out of arrival order, so a node's WriteBack X followed by its
       ReadShared X in another class could read the slice before the write.
     - Hang, stale data
     - The line queue is formed once, at allocation, in arrival order: a
       new entry is linked behind the youngest valid entry of its line, and
       only the head of a line's queue is issued.
     - ``hn_line_order`` (three and more requests to one line from
       different nodes and classes, and a WriteBack then a ReadShared from
       one node in two classes); the pipeline model with three requests on
       one line
   * - H2
     - A and B hold X in S. A's Upgrade sends SnpInvalidate to B and the
       dataless Comp at once. A stores X and then a flag, and B, whose snoop
       is still delayed, reads the new flag and then the old X from its S
       copy. A WriteUnique of a shared line completed the same way.
     - Stale read, two writers
     - Every completion waits for all of its transaction's snoop
       responses, and a WriteUnique writes the slice only after them.
     - ``hn_held_snoop`` (Upgrade and WriteUnique with a sharer whose
       response is held for many cycles, checked by the single-writer and
       latest-store rules); the message model
   * - H3
     - C's ReadShared Y in S3 evicts V, dirty at A, to a BIB entry that is
       valid only from the next cycle. D's ReadShared V is in S2 in that
       cycle and finds V neither in the forwarded row nor in the BIB. It
       allocates, reads the old V from the slice and is granted E while A
       still holds M.
     - Data corruption
     - S3 also compares its line with the victim that the previous S3 moved
       to the BIB and, on a match, waits for that BIB entry.
     - ``hn_victim_b2b`` (an allocation that evicts V, followed in the next
       cycle by a request for V, with V dirty at its holder),
       ``hn_cex_victim_nonalloc`` (the same with a WriteBack, ReadOnce,
       WriteUnique or Evict of V one to four cycles behind); the pipeline
       model
   * - H4
     - Class 0 at a tracker maximum of 2. Cores A and B each have a
       one-entry write-back buffer whose WriteBack waits at the intake.
       Their ReadShared completions arrive, but installing needs an
       eviction, so neither sends CompAck and neither entry retires.
     - Hang
     - A requester sends CompAck as soon as the completion arrives, and
       answers snoops to the line from its fill buffer until it is
       installed. The specification states this among the requester rules.
     - ``hn_compack_wb_buffer`` (requester models that write back only to
       make room for fills, with one-entry write-back buffers, under random
       traffic that keeps the tracker full) and
       ``hn_compack_wb_buffer.class_max`` (the same with class maxima of 1
       and 2); the message model with a one-entry write-back buffer
   * - H5
     - With silent clean drops the filter runs full, so every allocation
       evicts and holds a BIB entry for a snoop round trip, and a dirty
       victim adds a slice write. Eight BIB entries sustained only 0.4 to
       0.8 allocations a cycle, and the 95% completion figure over 20,000
       cycles could not hold for caching reads, since 19,000 of them
       overflow the filter and snoop.
     - Budget miss
     - The BIB has 16 entries. The 95% figure applies to requests that need
       neither a snoop nor an allocation, and a separate figure asks for
       one allocation every two cycles with the filter full and holders
       answering in 10 cycles.
     - ``hn_perf_cmp`` and ``hn_perf_alloc``
   * - H6
     - Node 3 sends ReadShared Y with ``s_req_strb`` all ones, a field the
       specification says is ignored. The intake writes the request's line
       and strobes into the data buffer, so the slice's R beat, merged only
       under clear strobes, is dropped and the CompData carries the request
       field. A WriteBack with zero strobes writes nothing.
     - Data corruption
     - The intake sets the strobes of every allocated slot by opcode: the
       request's strobes for a WriteUnique, all ones for a WriteBack, none
       for every other request.
     - Every home node test: the requester models drive random strobes and
       data on requests other than WriteUnique
   * - H7
     - A dirty BIB entry's B and a clean BIB entry's last snoop response
       arrive in one cycle, and a request is parked on the clean entry. The
       BIB reports one free a cycle, so the other free is lost and the
       request waits for ever.
     - Hang
     - The BIB reports one free a cycle, and an entry that has finished
       stays valid, matching lookups and counting as taken, until its free
       is reported.
     - ``hn_bib_two_frees``; the BIB checker asserts that every entry that
       goes invalid is reported
   * - H8
     - A request parked on a full BIB (or on a set whose ways are all busy)
       is woken by a free, but a request of another line that is looked up
       one cycle earlier takes the entry. With the right timing this repeats
       at every free.
     - Unbounded wait
     - A reservation, given to the oldest waiting request, holds back every
       other lookup that needs a BIB entry or touches the holder's set until
       the holder's lookup ends active (Bounded waits in the specification).
       H12 to H18 below are the review of that scheme.
     - ``hn_bounded_wait.bib``, ``hn_bounded_wait.set`` and
       ``hn_bounded_wait.quota``; the tracker checker's reservation
       assertions, on in every test; the pipeline model with the
       reservation
   * - H9
     - Two allocations in consecutive S3 cycles take the last free BIB
       entry if the full flag does not yet count the first of them, and the
       second overwrites a valid entry.
     - Lost holder
     - The full flag and the free index count the allocation of the
       previous cycle.
     - The BIB checker; ``hn_perf_alloc`` (an eviction every cycle with the
       BIB near full); the pipeline unit testbench (full BIB)
   * - H10
     - A WriteUnique's Comp waits in the completion unit under ``m_cmp``
       backpressure. Its tracker entry retired when the tracker handed the
       completion over, was taken by a ReadOnce of another line, and sent a
       snoop with the same ID while the WriteUnique's completion was still
       owed.
     - Two transactions on one snoop ID
     - A completion counts as sent when it leaves on ``m_cmp``. The entry
       retires only after that handshake.
     - ``hn_random.few_lines`` and ``hn_random.noncaching`` (the reference
       model checks that a slot belongs to one transaction)
   * - H11
     - Node 0 writes back X and then misses on X again. If its ReadShared X
       reaches the home node before its WriteBack X, the ReadShared reads
       the old X from the slice.
     - Stale data
     - A requester rule: a node's requests for one line reach the home node
       in the order it sent them, or the node waits for the Comp of its
       WriteBack or Evict before it asks for the line again.
     - The message model, whose nodes keep the second form of the rule;
       ``hn_line_order`` (a WriteBack and then a ReadShared from one node,
       in order)
   * - H12
     - The holder of the BIB reservation waits because its class is at its
       BIB maximum. A lookup of the same class, already in the pipeline,
       takes the entry that a free of that class gives back, and the
       holder finds its class at the maximum again. The same happens when
       another class's unused reserve raises the number of free entries
       the holder's class needs.
     - Unbounded wait
     - While the reservation is held, no other lookup takes a BIB entry,
       so a free is never taken from the holder and its class only drains.
     - ``hn_bounded_wait.quota``; the tracker checker (no other BIB
       allocation while the reservation is held)
   * - H13
     - Request A holds the BIB reservation and waits for a way of set S,
       request B holds the way reservation of S and waits for a BIB entry.
       Neither uses what it protects, and a streamer on other sets keeps
       the free BIB entries at one.
     - Unbounded wait
     - One reservation for both resources, given to the oldest request
       waiting for either.
     - ``hn_bounded_wait.bib`` and ``hn_bounded_wait.set``; the pipeline
       model
   * - H14
     - The holder of the way reservation waits for a way of S. A
       transaction of S retires, and the next request of that line, a
       ReadOnce, is looked up before the holder and makes the way busy
       again. Repeated on every retire.
     - Unbounded wait
     - While the reservation is held, every other lookup of the holder's
       set waits, whatever it needs, so ways of the set only become free.
     - ``hn_bounded_wait.set``; the tracker checker
   * - H15
     - A reservation is released and given to the next holder two cycles
       later. A lookup deciding in between takes the last free BIB entry,
       and a lookup of the new holder issued before the assignment is
       judged as a non-holder and is not repeated.
     - Wrong bound
     - Assignment in the cycle after the release, holder status judged at
       the decision, and a holder's lookup that ends waiting is repeated.
       The one-cycle gap is stated.
     - The tracker checker (oldest first, holder served within two of its
       lookups)
   * - H16
     - Forty requests wait for the BIB and each free wakes them all, so
       the holder's lookup competes with forty others for the one lookup a
       cycle.
     - Throughput, ambiguity
     - While the reservation is held, frees and retires wake only the
       holder, and its release wakes every waiting request once. The class
       round-robin of the issue arbiter keeps other classes' turns.
     - ``hn_perf_alloc`` and ``hn_isolation``
   * - H17
     - With default tracker quotas a request waits in the holding buffer
       for its class's room while an interconnect that ignores the room
       bits presents requests of an under-reserve class each time an entry
       frees. The specification did not say which of the two enters.
     - Ambiguity, starvation
     - At most one request enters a cycle, and a waiting request that may
       take an entry goes before the request of that cycle's handshake.
     - ``hn_room_ignored``; the intake checker
   * - H18
     - A reset was not stated to clear the reservation or the waits.
     - Ambiguity
     - The specification states it. The reviewer also held that a holder's
       lookup can never wait for its line in the BIB. The pipeline model
       showed that it can (a request that was given the reservation after
       its line was evicted while it waited), so the release on that wait
       stays.
     - ``hn_reset_busy``
