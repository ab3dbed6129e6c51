================================
Sandalwood-OBB Microarchitecture
================================

.. sectnum::

Pipeline
========

Every event takes one fixed path through the block. Ingress starts an event
in an even cycle *S*, the order table reads both halves in *S* + 1 and resolves
the order in *S* + 2, the ladder makes one pass in the odd cycle *S* + 3, the
level store finishes the read-modify-write of levels below the ladder in
*S* + 4 to *S* + 6, and egress queues the record at the end of *S* + 6. Nothing
stalls between ingress and egress, so an event never waits once started. The
even ladder cycles carry refill appends.

The units exchange the packed structs of ``sdw_pkg``. The table below lists
the buses between units and the cycle in which each is valid.

==============================  =========  ==================================
Bus                             Cycle      Content
==============================  =========  ==================================
ingress_ordtab_event_s0         S          Checked event, combinational
ordtab_sched_sel_book_s2        S+2        Book whose ladders are selected
ordtab_sched_event_s3           S+3        Order resolved, level changes
sched_ladder_op_s3              S+3        Ladder pass, commit arrives late
ladder_sched_result_s4          S+4        Tops, change results, status
sched_deep_a/b_*_s4             S+4        Store accesses of the two changes
sched_egress_done_s6            S+6, S+7   Completed event for the record
==============================  =========  ==================================

Order Table
===========

Both halves are single-port RAMs. Events read in odd cycles and write in even
cycles through a one-entry write buffer, so a read and a write never meet on
one half. An event that reads a set before the previous event's write lands
takes the pending write from the buffer. The stash is a flop array compared in
*S* + 1. Each half has a scrubber that reads and rewrites sets in the slots
events leave. A scrub write is cancelled when an event writes the same set
between the scrub read and the scrub write.

Ladder
======

One compare-and-shift datapath serves all 32 ladders. In the cycle before a
pass both sides of the pass's book are copied into a working register. The
pass result goes into a result register, which holds the passed side and the
status of both sides of its book, and is written back to that book's ladder
flops in the next cycle. A selection of the book in that cycle reads the
result register instead of the ladder flops, and so does the status seen by
the refill engine. A pass that directly follows a pass on the same book reads
the result register in place of the working register, so passes on one book
can follow each other in consecutive cycles. The path through the pass then
ends at the result register alone, and neither the write back to the 32
ladders nor the selection mux follows the pass in the same cycle.

The pass applies both changes of an event in order, which lets a
price-changing modify remove its old level and insert its new one together.

The rules below bind every user of the ladder.

* A pass must follow a selection of the same book in the cycle before.
* When both changes are valid their keys differ. A dcount of 2'b10 is illegal.
* A change at or better than the horizon is applied in the ladder. A change
  below the horizon leaves the ladder unchanged and is reported with
  in_ladder = 0, so the store must read the level.
* A created level takes dqty[31:0] as its quantity and a count of 1.
* qty_wrap is set when the old quantity plus dqty exceeds 2^32 - 1. It is never
  set on a created level.
* An insert that makes 35 entries drops the last one and lowers the horizon to
  the new last key.
* An append is accepted only when the horizon is finite and equals the append's
  search key. It takes up to 34 - n levels. The horizon becomes infinite when
  every found level fits and the search was exhausted, and otherwise moves to
  the last appended key.
* With commit = 0 the result is valid but uncommitted, both change results and
  append_accepted are 0, and the tops and status show the ladder unchanged.
* The horizon key is undefined while horizon_inf is set, and a top's level is
  undefined while its valid bit is 0.

Level Store and Refill
======================

The level store keeps quantity and count for every slot of every window in one
1R1W RAM. The leaf bitmap is held twice, so find-next can read two words in
one cycle, and the summary bitmap is in flops. A change that the ladder applied
is written without a read. A change below the ladder is read in *S* + 4 (the
second change of a modify in *S* + 5) and written back with forwarding of the
writes in flight.

Find-next returns up to four occupied keys after a start key, which fill two
refills at once. Up to eight refill contexts are in flight, at most four per
book side. Each event pass is applied to every context of its book side in the
same cycle: a new level that falls before the found ones is inserted, a found
level that empties is dropped, and a quantity change is added. A context is
reissued only when its search key no longer equals the ladder's horizon, when
its book is cleared, when it is evicted because all eight are busy, or when
all its levels emptied while more may exist.

Overflow Store
==============

The overflow store is built and tested as a unit and is not yet connected. Its
256 entries are kept sorted by book side and key, with holes. Stage 0 compares
the operation with every entry. Stage 1 replays the previous operation's moves
on those compare vectors, so back-to-back operations see each other, then
finds the insertion point and the nearest hole and shifts. An insertion shifts
down into the next hole, or up into the nearest earlier hole when none follows.
