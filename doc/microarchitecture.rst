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

==============================  ==========  ==================================
Bus                             Cycle       Content
==============================  ==========  ==================================
ingress_ordtab_event_s0         S           Checked event, combinational
ordtab_sched_sel_book_s2        S+2         Book whose ladders are selected
ordtab_sched_event_s3           S+3         Order resolved, level changes
sched_ladder_op_s3              S+3         Ladder pass, commit arrives late
ladder_sched_result_s4          S+4         Tops, change results, status
sched_deep_a/b_*_s4             S+4         Store accesses of the two changes
sched_ovf_op                    S+3, S+4    Overflow change of the event
ovf_sched_result                S+5, S+6    Overflow level after the change
ovf_sched_early_error           S+5         Error of the second change
sched_egress_done_s6            S+6 to S+9  Completed event for the record
==============================  ==========  ==================================

Ingress
=======

Accepted beats wait in a two-entry input queue. In every odd cycle ingress
chooses the beat that starts in the next cycle and registers it, and the
start cycle checks the beat's book against the block again. The input
candidate is the beat at the queue head after the odd cycle, and it goes
ahead of the hold buffer because it must start within two cycles. When a
held beat is startable too, a release flag is set. The flag keeps
``s_axis_tready`` low in the next two cycles, and the held beat is chosen in
the next odd cycle. A held beat is also chosen when the input has no
candidate.

The ready flop for an odd cycle requires an empty queue and no release flag.
The ready flop for an even cycle also allows one waiting beat, but only when
that beat was chosen in the cycle that computes the flop. A waiting beat
whose choice was blocked would otherwise start in the new beat's slot and
push it two cycles late.

A head whose own book is blocked or has beats in the hold buffer moves to the
hold buffer. When every book is blocked, by a held refill slot or a nearly
full wait buffer, the head stays in the queue and starts first once the block
falls, because such a block holds start slots rather than a book.

Order Table
===========

Both halves are single-port RAMs. Events read in odd cycles and write in even
cycles through a one-entry write buffer, so a read and a write never meet on
one half. An event that reads a set before the previous event's write lands
takes the pending write from the buffer. The stash is a flop array compared in
*S* + 1. The stale flags of ingress, joined with the table's own error flags,
are sampled in *S* + 1 of every event, and the ways and stash entries of a
book stale in that view count as free. Ingress hears of a table error only
after the next event has started, so that event can arrive dropped for its
sequence or type. When the table's own flag of its book was set before it, the
event is turned into a drop of a stale book and its error is removed. The
scheduler does the same in S+3 for errors of the level pipeline. Each half has
a scrubber that reads and rewrites sets in the slots events leave. A scrub
write is cancelled when an event writes the same set between the scrub read
and the scrub write.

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

The level store keeps quantity and count for every slot of every window. It is
split into two 1R1W banks of 65,536 words by bit 0 of the key, which together
hold the same bits as one store. The leaf bitmap is held twice, so find-next
can read two words in one cycle, and the summary bitmap is in flops. A change
that the ladder applied is written without a read. A change below the ladder
is read in *S* + 4 (the second change of a modify in *S* + 5) and written back
with forwarding of the writes in flight. Every write goes to the bank of its
key, and at most one write is made per cycle. The level store and leaf RAMs
are written one cycle after the update, from a register copy that drives only
the macro pins, because the write data and address nets fan out to over a
thousand tile pins. A read forwards the two writes that it misses that way.

An event reads at most one bank per cycle. The bank it leaves serves one read
of a refill, a slide or a snapshot step in the same cycle. Each refill context
offers its first unread level of each bank. A context reads only for a side
that is short, and only while the side lacks more levels than the context and
its predecessor already hold or have asked for. Up to two levels further ahead
are read in cycles that no such read wants. A full side therefore reads
nothing, and the keys found ahead for it wait unread until the side is short.
Reading ahead for full sides spent the read cycles that a stream of removals on
one bank needs, and those reads were lost whenever their context was evicted.
The refill read goes to the first unread level of a needed head context unless
an event reads that level's bank in the same cycle, and then to the best unread
level of the other bank. Contexts of one rank take turns for reads and for
appends, and a side whose reserve is empty appends first, because under a fixed
order one short side waited hundreds of cycles for its reads. A slide or
snapshot read whose bank is taken waits. A second read port only for refills
would have doubled the store, which is the largest array of the block, while
the two banks take the same 1,024 macro tiles as one.

An event that takes a ladder level reads the store at most once, because the
ladder supplies the old value of its ladder level. A modify that moves its
level below the ladder reads only in *S* + 5, so its *S* + 4 cycle leaves both
banks to the refill, and every level taken comes with one free read cycle.
Events that read in both cycles, such as modifies whose old and new levels
both lie below the ladder, can keep one bank busy in every cycle. A refill
read that has been refused for 4 cycles in a row therefore becomes urgent,
so the move engine gives way to it, and it raises ``refill_sched_hold_start``
for 2 cycles. The scheduler then starts no event in the start slot that the
hold covers, which leaves both banks free in *S* + 4 and *S* + 5 of that slot.
A refill read is never refused for more than 15 cycles in a row, which the
refill checker asserts (``refill_read_wait_bounded``). The hold is raised at
most once every 9 cycles, and it is the only backpressure that refills put on
the input.

Find-next reads two leaf words in *F* + 1: the word of the start key and the
next word after it whose summary bit is set. It returns, in *F* + 3, the first
four occupied keys after the start key in price order, and the start key
itself first when the request sets ``first``. A start key better than the
window searches from the anchor key on, and one at or past the window's end
finds nothing. The result is marked exhausted when no occupied key of the
window follows the keys it returns. A summary bit changes at the end of the
update cycle and its leaf word one cycle later, from the write register, and a
search that reads the leaf word in that cycle sees the new word. A search that
meets an update emptying a word of its side in its request cycle returns a
prefix of the occupied keys, marked exhausted. The ``deepfind`` unit test
checks these rules against its own model.

Find-next returns up to four occupied keys after a start key. They fill two
contexts at once, the second starting after the first one's second key, or one
context when no second context is free. Up to eight refill contexts are in
flight, at most four per book side. A context holds up to four levels in
slots of no fixed order, and every field of a slot or of the context is a
register written under its own enable. The rank of each slot is found by
comparing the six pairs of slot keys, so the first two levels (the next
append), the best unread level of each bank and the deepest level come from
one-hot selects rather than from a sorted list. A read returns one cycle
after its issue to the slot that issued it, which is marked for that cycle,
so the return compares no key. A slot reloaded in the issue cycle drops the
mark and ignores the return.

Each event pass is applied to every context of its book side in the same
cycle. A change at a slot's key is added to the slot, or to the changes that
its outstanding read will miss, and a known level that empties frees its slot.
The two changes of a pass have different keys and every slot lies after its
context's search key, so a slot takes at most one change and no sum of the two
is formed. A new level inside the context's range takes a free slot. When all
four are taken, the new level replaces the deepest one if it is better and the
context is capped at the level it could not keep. When the bitmap result
arrives, the found keys take the slots, and of the levels created while the
search was in flight the best two are kept when they fit beside the found
ones, and otherwise only the best one. The context is capped at the first
created level it does not keep. A stream of new levels just past the horizon
therefore still lets every search hand over at least one level. A search then
follows from a capped context's last level while it drains, once the side's
ladder holds fewer than 34 levels. A full side leaves the spare contexts to
other sides. A context is reissued only when its search key no longer equals
the ladder's horizon, when its book is cleared, when it is evicted because all
eight are busy, or when all its levels emptied while more may exist.

The commit of an event pass depends on the wrap flag of slot A, which leaves
the level store late in the cycle. The contexts therefore take every pass
that is not a clear at once, and the commit is registered. A pass that did not
commit but carried a level change kills the contexts of its side in the next
cycle and holds back that side's append in that cycle, so no level of a
dropped event reaches the ladder. A dropped pass without a change touched no
context and kills nothing. This matters for an undefined type, whose side
comes from a side bit that only an add uses.

A context whose window search comes back exhausted while its side has overflow
levels continues with an overflow search (OvfFind) after its own search key,
which returns the next two overflow levels of the side with their quantities
and counts. Overflow levels lie beyond every key of the window, so they follow
the window levels of the context. Overflow searches are requested in even
cycles only, so that every result lands in an even cycle, when no live pass
is applied. They are granted in an even cycle that the second change of a
modify and the slide engine leave on the overflow port, and the
result returns two cycles later. Searches of different contexts overlap, at
most one per context. Each result is matched to the context granted two cycles
before, and it is dropped when that context was killed or reissued in between.
A request that has waited 4 cycles goes ahead of the slide engine. If it is
still refused, it raises ``refill_sched_hold_start`` as a
read does, which frees the port in *S* + 3 and *S* + 4 of the held slot, so no
overflow search waits more than 15 cycles (``refill_ovf_wait_bounded``).

The overflow result holds every change that reached the overflow store before
the grant, so a context waiting for it ignores overflow changes until the
result. The overflow changes of the pass between the grant and the result are
added to the found levels as they are merged, and a level that pass created
caps the context. A context that continues from an overflow level searches the
overflow store at once, without a window search. When a result returns two
levels and more may follow, and its context holds no other level, the next
overflow search of the side is issued in the same cycle from the second level.
When no other context waits for the port, that search is requested in the same
cycle as well, from the result alone, so one side can take two overflow levels
every 2 cycles. The request is not derived from the issue logic, because that
logic depends on the move engine's kill, which depends on the overflow port. It
counts only when the issue takes the same side, and its result is dropped
otherwise. A capped context of a side that holds overflow levels is not
followed by a search. It drains first, and the next search then starts from the
ladder's horizon. A context waiting for an overflow search, or ending on an
overflow level, is cancelled when its side's anchor switches, together with
every context chained behind it in the same cycle. Otherwise the context behind
would count as a second head of its side until its own kill one cycle later. A
side starts no search in the cycle after the move engine ends, because the
anchor register takes the engine's switch only then and a search against the
old anchor would miss the levels that the slide has just restored. The append
of an exhausted overflow search makes the horizon infinite, so the ladder
always holds the best 34 levels of both stores once its refills have settled.

Store Locations
===============

Each change is placed in S+3 against its side's one anchor, taken in S+2 from
the next state of the anchor registers, so a switch made in S+2 is already
seen. A release in S+5 of the previous event of the side is applied in S+3.
A key inside [*A*, *A* + 4,095] belongs to the level store and a deeper key to
the overflow store. The test takes the key less the anchor in 34 bits, one
more than a key, because at the ends of the price range the difference
reaches 2^32 + 320 and a 33-bit difference would wrap to a key better than
the window. Find-next and the snapshot walk take their start key and cursor
against the anchor in the same width. A better key can only be a new best
level, whose slide always moves levels, and it is written by the slide engine
once its word has been spilled. The first level of a side with no anchor
always belongs to the level store. The level store address is the key's low
12 bits, so it never depends on the anchor.

The first change of an event that belongs to the overflow store is sent there
as an update in S+3, so its result returns in S+5 beside the slot A read. A
modify whose two changes both belong there sends the second in S+4, and its
record takes the late path. A clear sends a clear of its book in S+3. An
event dropped in S+3 because a wrap of its book was found in S+5 leaves the
port idle in that cycle. The wrap flag leaves the level store late in the
cycle, so it only gates the request and never selects the port's owner. The
overflow store takes one op per cycle, and its owners are listed in the table
below.

==============  ===========================================================
Cycle           Owner
==============  ===========================================================
S+3 (odd)       First overflow change of the event, or the clear of a book
S+4 (even)      Second overflow change of a modify
Any free cycle  Slide engine, then a refill search (even cycles only), then
                the snapshot walk
==============  ===========================================================

Each side counts its live levels from the ladder results and from the store
results of changes below the ladder. A side's anchor is released in the S+5 of
the event that brings the count to 0, and an event in S+3 in that cycle
already sees the side without an anchor.

Each side also keeps a lower bound of its best overflow key for the slide
decision. The bound takes the minimum with the key of every overflow op that
can create a level of the side, in the cycle the op is issued. A clear of the
book sets it to none. A refill search that started below the bound reloads it
with the first level it returns, or with none when it returns nothing, unless
an op that can create a level of the side was issued while the search was in
flight. A bound that is too low only makes a worse slide move levels that are
not there.

Anchor Sliding
==============

Every committed event and append pass gives its side's new top *T* to the
slide unit (``sdw_sched_slide``) in S+4, and the slide is decided in that
cycle. The guard-band bounds *A* + 256 and *A* + 511 of each side are kept in
registers beside the anchor, so the band check is two compares. A top outside
the band gives the target *A'* = floor64(*T*) - 320 and the mask of leaf words
that change hands, which depends only on *T*\ [11:6] and *A*\ [11:6]. A side
with a slide pending or running is not checked, because its book is stopped
and its top cannot change until the slide ends.

A slide moves nothing under the rules in the table below, and any case that
cannot be decided in the cycle counts as moving levels.

==============  ===========================================================
Slide           Moves nothing when
==============  ===========================================================
Better          No leaving word has its summary bit set, no change of the
                side in S+4 to S+6 with dcount +1 in the level store falls
                in a leaving word, and no change of the trigger lies
                better than *A*
Worse           The side's best overflow key bound is above *A'* + 4,095
                (none counts as above), and the trigger has no change
                with dcount +1 in the overflow store
==============  ===========================================================

The decision is registered at the end of S+4. A slide that moves nothing
takes effect from S+5: the book's next event, whose S+3 is the trigger's S+5,
and a pass of the side in that cycle take *A'* and its bounds from the
decision register, and the anchor register and the bounds take them at the
end of S+5. A slide
that moves levels sets the side's running flag and starts an engine context
in S+5 (``sched_move_start_valid``) with *A*, *A'* and the trigger's change
better than *A*, if there is one, as an absolute level from the ladder
result. When no context is free the side is marked pending with its target
and that level, and pending sides start lowest first, ahead of a new slide,
as contexts free up. A book is stopped while either of its sides is pending
or running. The engine reports the end of a slide with its side and *A'*, the
anchor register and the bounds take *A'* at the end of that cycle, and the
running flag clears with them, so the book is ready again in the next cycle.
CNT_SLIDE counts every slide once at its anchor switch. A slide that moves
nothing is counted in the cycle after its decision and an engine run at its
end. When both meet in one cycle, the fast one waits in a per-side mask for
a cycle with no switch.

A refill append whose side's ladder is empty may set the top, and its slide
is decided in the append's S+4, which is the S+3 of an event of its book that
was in S+2 in the append's cycle. That event was placed against the anchor
the slide may switch, so it is pushed into the wait buffer in S+3 and placed
again when it replays. No head of the append's book is taken in the
append's cycle.

Refills of a sliding side are bounded by the keys that *A* and *A'* both keep
in the window, from the cycle the side is pending or running. A side starts
no search in the cycle its slide ends or in the cycle after, because the
anchor register takes the engine's switch only at the end of that cycle. The
refill is told of one anchor switch per cycle, and the fast one of two
switches in one cycle waits in a per-side mask.

Events During a Slide
---------------------

A book with a slide pending or running is stopped after the order table. In
S+3 each event is checked against its book's pending and running flags and
against the wait buffer's waiting flag of the book. An event of a stopped book
does not pass: its ladder op is invalid, it sends nothing to a store or the
overflow store, changes no counter and raises no stale request. It is pushed
into the wait buffer (``sdw_sched_wait``) with its level event exactly as S+3
received it. Clears, rejected events and events of a stale book wait in the
same way, so the engine never meets a clear of its own book.

The wait buffer holds 32 events of all books and keeps each book's events in
order. A book is ready once neither side is pending or running. The buffer
offers a registered head in S+2, the oldest event of the book that the event
in S+2 belongs to when that book is ready and waits, and otherwise the oldest
event of a ready book. The scheduler takes the head into a replay register in
S+2 in either of two cases, and the head passes S+3 in the next cycle like a
started event:

* no event is in S+2, and the head's book is selected for the ladder instead;
* the event in S+2 is of the head's book, and it is pushed behind the head in
  S+3.

No head is taken in the S+2 of a start slot that the refill holds
(``refill_sched_hold_start``), which also blocks every book at ingress in its
start cycle, so the slot reaches the level pipeline empty. No head is taken
either while its book is held at ingress for a short ladder, a flag that is
registered, so the head sees it a cycle late. The end of a slide can release several
events of the book back to back, and without that hold a run of deletes
could empty the ladder ahead of the refill, so that a record showed its side
empty while levels remained.

In the second case the head is not taken while a pass of its book is in S+4,
because that pass may stop the book again. In the first case a replayed event
that meets a new stop in S+3 is pushed back at the front of its book. A
replayed event re-checks its book's stale flag in S+3, so it is dropped when
its book went stale while it waited, and its record is made in the S+5 or
S+6 that its ladder cycle owns. No other record uses that cycle.

Every book is blocked at ingress while the wait buffer has 4 or fewer free
entries. Between the cycle the count is read and the block taking effect at
most three events reach S+3, so the buffer never overflows, which its
checker asserts. A pushed event gives back the two egress beats taken at its
start, and a head is taken only while egress has room for a replay and a start
in the same cycle, when the replay takes its two beats again.

A level lost by a spill makes its book stale. The engine reports the book
once per slide, and the report goes to the register block, which sets
ERR_OVF_FULL and counts it, and to the stale unit, which sets the book's stale
flag. The stale request to ingress carries the book's epoch in the scheduler,
which is the trigger's, because a later clear of the book is still waiting.
Ingress ignores the request when the clear has moved the epoch on. The book's
next event in S+3 that is not a clear is dropped as an event of a stale book
and raises no error. A clear clears the stale flag.

A modify whose two changes both belong to the overflow store gets its second
result in S+6, while the next event of its book may already be in S+3 in the
modify's S+5. The overflow store therefore decides the second change's wrap
or full store in its stage 0, in S+4, and registers the outcome as
``ovf_sched_early_error``. Stage 0 sees the array without the first change,
which is an update of another key that removes at most its own entry, so the
store takes that removal from stage 1 when it checks for a free entry. The
next event of the book is dropped in S+3 from the flag as from a first-change
error, and the stale flag follows from the result in S+6. The store's checker
asserts that the flag matches the result wherever the op ahead cannot move
the outcome.

The scheduler checker asserts that no event of a stopped book passes S+3,
and so changes no ladder, store or counter while its book's slide runs, and
that every engine context ends within its cycle bound.

Slide Engine
------------

The slide engine (``sdw_sched_move``) has four contexts
(``sdw_sched_move_ctx``), each holding one sliding book side from its start
to its anchor switch. A slide that moves levels is handed over in S+5 of its
trigger, from the decision registered at the end of S+4, together with the
old anchor *A*, the target *A'* and, for a better slide, the trigger's own
level when it lies better than the old window. It goes to the lowest idle
context, and the side's refill contexts are killed in the same cycle. The
trigger's own store writes reach the level store by S+7 at the latest, and
nothing else of the book can write the side meanwhile because its later
events are stopped. The first leaf read of a context is therefore placed in
S+7, where the store forwards every write up to the read cycle, and its
summary clear in S+8, because a clear in the cycle of a write to the same
word would leave the summary bit set.

A better slide spills the leaving words, which hold the keys
[*A'* + 4,096, *A* + 4,096). In S+5 the context takes the side's summary
bits of those words, rotated so that bit *p* is the word *p* words past the
old anchor's word. It takes them again in S+6 and adds any word that a write
of the event before the trigger, landing in S+5, has just made occupied. The
trigger's own writes in leaving words can only remove levels, because its
new level is the touch. In every odd cycle the context with the next turn reads
the two deepest of its remaining words, one from each leaf replica, and
find-next is held off in the even cycle before (``move_sched_find_hold``) so
that the engine never waits for a leaf read. The words enter a four-word
queue of the context. Each cycle the context reads one level from the level
store, taking the highest bit of its oldest word, so levels leave deepest
first. The level read returns in the next cycle into the context's level
buffer of four entries, and an overflow op register in front of the store
inserts one level per cycle while later reads go on. The summary bits of
every leaving word are cleared in S+8. The trigger's own level is written
through slot B once the last level read of the spill has been issued,
because its slot is one that the spill reads.

An insert that finds the overflow store full loses its level. The engine
reports the first such loss of each slide on ``move_sched_lost_valid`` in the
cycle after the result, which is never later than the slide's done. Later
inserts of the slide keep going, so the deepest levels are the ones kept while
the store has room.

A worse slide clears the summary bits of the reused words, which will hold
the keys [*A* + 4,096, *A'* + 4,096), in S+8. It then takes the side's
overflow levels above *A* + 4,095 and below *A'* + 4,096 in key order, one
take per granted cycle with up to four takes and buffered levels per
context, and writes each level through slot B in an even cycle. Takes stop
at the first result that is empty or marked exhausted.

A context is done once every op it issued has returned, its buffers are
empty, its summary clear has been made and its last store write has reached
the store and the summary bitmap, which is 2 cycles after slot B takes the
write. The engine then signals ``move_sched_done_valid`` with the side and
*A'* for one cycle *D*, one context per cycle. The book's next event may
pass the ladder from *D* + 1 on.

The engine's shared ports and the grant that the engine expects on each are
listed in the table below. Contexts share each port round robin.

==================  ==========================  ==================================
Port                Shared with                 Grant
==================  ==========================  ==================================
Leaf words          Find-next (odd cycles) and  Odd cycles only, always granted
                    slot reads (even cycles)    because find-next is held off
Level read          Event reads, refill reads,  Waits while an event reads the
                    snapshot reads              bank or a refill read is urgent
Overflow op         Event changes in S+3 and    Every cycle that no event change
                    S+4, refills, snapshots     or clear uses
Slot B write        Event second changes        Even cycles, ahead of event
                                                second changes
Summary clear       None                        Every cycle
==================  ==========================  ==================================

The requirements' 24 cycles count from the cycle *a* in which the trigger's
beat is accepted to *D*, the cycle after which the book's next event may
apply. The trigger starts in *S* = *a* + 1 or *a* + 2, so the budget ends at
*S* + 22 in the worse case. The table below gives the plan for 4 levels with
every port granted at once, for a spill with its levels in one leaf word or
in four, and for a restore.

======  ===============================  ===============================  ===============================
Cycle   Spill, one word                  Spill, four words                Restore
======  ===============================  ===============================  ===============================
S+4     Decision registered              Decision registered              Decision registered
S+5     Start, summary bits taken        Start, summary bits taken        Start, take bounds formed
S+6     Leaf read chosen, find-next      Leaf read chosen, find-next      Take 1 chosen
        held off                         held off
S+7     Leaf read of word 1              Leaf read of words 1 and 2       Take 1 issued
S+8     Word 1 queued, summary clear     Words 1 and 2 queued, next leaf  Take 2 issued, summary clear
                                         read chosen, summary clear
S+9     Level read 1                     Level read 1, leaf read of       Take 3 issued, level 1 buffered
                                         words 3 and 4
S+10    Level read 2, level 1 buffered   Level read 2, level 1 buffered   Take 4 issued, level 2
                                                                          buffered, write 1
S+11    Level read 3, insert 1 chosen    Level read 3, insert 1 chosen    Level 3 buffered
S+12    Level read 4, insert 1 issued    Level read 4, insert 1 issued    Write 2, level 4 buffered
                                                                          and exhausted, take 5 issued
S+13    Insert 2 issued                  Insert 2 issued
S+14    Insert 3 issued, result 1        Insert 3 issued, result 1        Write 3, take 5 returns empty
S+15    Insert 4 issued, result 2        Insert 4 issued, result 2
S+16    Result 3                         Result 3                         Write 4
S+17    Result 4                         Result 4
S+18    Done                             Done                             Write 4 in the store, done
======  ===============================  ===============================  ===============================

Both plans end at *S* + 18, which is 20 cycles after *a* when the trigger
waited one cycle to start and 4 cycles inside the budget. The margin is
what is left for the bounded waits on the level read and overflow ports. A
spill of *n* levels ends at *S* + 14 + *n*. A restore of *n* levels ends at
*S* + 10 + 2 *n* from 3 levels on, because slot B takes a write only in even
cycles, and a restore of 1 or 2 levels ends at *S* + 13 or *S* + 14, when the
takes issued before the first result have returned. A trigger level written
by a spill goes through slot B in the first even cycle after the last level
read and lands by the spill's last result.

Scheduler Hierarchy
===================

``sdw_sched`` keeps the event path from S+3 to S+6: the ladder select and
pass, the stop and replay around the wait buffer, the overflow changes of the
event and the event record stages. The rest of the scheduler is placed in the
units listed in the table below, each instantiated directly in
``sdw_sched``. The refill engine contains its eight refill contexts
(``sdw_sched_refill_ctx``), and the slide engine its four slide contexts
(``sdw_sched_move_ctx``).

==============  ======================  =========================================
Instance        Module                  Content
==============  ======================  =========================================
u_refill        sdw_sched_refill        Refill engine
u_locate        sdw_sched_locate        Store location of the changes in S+3
u_slots         sdw_sched_slots         Level store slots A and B in S+4
u_overflow      sdw_sched_overflow      Overflow port owners, levels and best
                                        key bound per side
u_result        sdw_sched_result        Store results in the record, S+5, S+6
u_total         sdw_sched_total         Live levels per side, release when empty
u_stale         sdw_sched_stale         Stale flags and requests to ingress
u_slide         sdw_sched_slide         Slide decision, stop and engine starts
u_wait          sdw_sched_wait          Wait buffer of stopped events
u_move          sdw_sched_move          Slide engine
u_search        sdw_sched_search        Find-next and level read port sharing
u_anchor        sdw_sched_anchor        Anchor registers and guard-band bounds
==============  ======================  =========================================

Egress
======

The output queue keeps a count of free beats. A start takes two beats, a
replay of a waiting event takes two and a walk record takes one. A pushed
event gives its two back, and a one-beat record and every beat sent give one
back each. Starts and replays see registered room flags computed from the
count after the takers of the cycle before. A start needs two beats and a
replay four, because a start can share its cycle, and each needs one more
while a walk record is urgent. A walk record that turns urgent in a cycle is
not yet counted by those flags, so a forced push compares the count with the
beats that the start and the replay of the same cycle take. The egress checker
asserts that the count stays within the 32-beat queue and that free beats,
beats held by started events and queued beats always add up to 32.
