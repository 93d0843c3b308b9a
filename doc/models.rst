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
completes. It explores about 4.5 million states in under two minutes on eight
cores.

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
