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
sched_egress_done_s6            S+6 to S+9  Completed event for the record
==============================  ==========  ==================================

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
offers its first unread level of each bank. The refill read goes to the first
unread level of the head context unless an event reads that level's bank in
the same cycle, and then to the best unread level of the other bank. A slide
or snapshot read whose bank is taken waits. A second read port only for
refills would have doubled the store, which is the largest array of the block,
while the two banks take the same 1,024 macro tiles as one.

An event that takes a ladder level reads the store at most once, because the
ladder supplies the old value of its ladder level. A modify that moves its
level below the ladder reads only in *S* + 5, so its *S* + 4 cycle leaves both
banks to the refill, and every level taken comes with one free read cycle.
When all keys fall in one bank, that cycle is the only one the refill gets, so
refill reads keep pace with such a stream but cannot catch up a backlog until
it pauses. Only events that read in both cycles, such as modifies whose old
and new levels both lie below the ladder, can keep one bank busy in every
cycle. They take no ladder level, but they hold off a refill whose unread
levels all lie in that bank for as long as they last.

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
flight, at most four per book side. Each event pass is applied to every
context of its book side in the same cycle: a new level that falls before the
found ones is inserted, a found level that empties is dropped, and a quantity
change is added. A context holds up to four levels. When a fifth would enter,
it keeps the best four and is capped at the first level it cannot hold. A
search then follows from its last held level while the context drains, once
the side's ladder holds fewer than 34 levels, so a cap never stops the refill
of a side that keeps creating levels past its contexts. A full side leaves the
spare contexts to other sides. A context is reissued only when its search key
no longer equals the ladder's horizon, when its book is cleared, when it is
evicted because all eight are busy, or when all its levels emptied while more
may exist.

A context whose window search comes back exhausted while its side has overflow
levels continues with an overflow search (OvfFind) after its own search key,
which returns the next two overflow levels of the side with their quantities
and counts. Overflow levels lie beyond every key of the window, so they follow
the window levels of the context. The search is granted in a cycle that
events, the move engine and held writes leave on the overflow port, and its
result returns two cycles later. Searches of different contexts overlap, at
most one per context. Each result is matched to the context granted two cycles
before, and it is dropped when that context was killed or reissued in between.
A request that has waited 4 cycles goes ahead of the move engine and held
writes, so from then on it waits only for events and clears. The result holds
every change that reached the overflow store before the grant, so the context
drops the overflow changes it applied before the grant and ignores them until
the result. A change that an event sends to the overflow store after the grant
is applied to the found levels, either from the pass in the cycle after an
even-cycle grant or by the pass in the cycle of the result. A context that
continues from an overflow level searches the overflow store at once, without
a window search. When an even-cycle result returns two levels and more may
follow, and its context holds no other level, the next overflow search of the
side is started in the same cycle from the second level, so one side can take
two overflow levels every 4 cycles. A capped context of a side that holds
overflow levels is not followed by a search. It drains first, and the next
search then starts from the ladder's horizon. A context waiting for an
overflow search, or ending on an overflow level, is cancelled when its side's
anchor switches. A side starts no search in the cycle after the move engine
ends, because the anchor register takes the engine's switch only then and a
search against the old anchor would miss the levels that the slide has just
restored. The append of an exhausted overflow search makes the horizon
infinite, so the ladder always holds the best 34 levels of both stores once
its refills have settled.

Store Locations
===============

Each change is placed in S+3 against its side's anchor as the flops held it
in S+2, corrected for an anchor switch or release in that cycle. A key inside
[*A*, *A* + 4,095] belongs to the level store, a deeper key to the overflow
store, and a better key is held. The first level of a side with no anchor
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
Any free cycle  Slide engine, then a held write beyond the window, then a
                refill search, then the snapshot walk
==============  ===========================================================

A held change is always in the ladder, so its store part is an absolute
level. It waits in a buffer of 16 entries, one per key with the last write
kept, and is written through slot B in an even cycle that no event uses once
its side's anchor covers the key and no context moves the side's levels.
Entries of other sides keep draining while a side slides, and the move
engine keeps priority on slot B and on the overflow port. Before a context
plans, an entry lands against the old anchor, which is safe because a live
level that the plan would leave better than the window is the touch and
replaces the plan first. No entry is taken in the cycle its side's anchor
switches, because its store was chosen against the anchor before the switch. Every book is
blocked at ingress while fewer than 6 entries would be free after this
cycle's writes. Between that cycle and the block taking effect at most three
started events reach S+4, each with at most two held changes, so a held write
always finds an entry, which the held-write checker asserts
(``held_write_never_lost``). A second slide can leave the key deeper than
the window before the entry is written, and the entry is then inserted into
the overflow store (OvfInsert) in a free cycle of its port. A level lost to a
full store there is reported like a level lost by a spill. A later store write
of the same key removes the entry. Every change of a key whose entry waits is
found in S+3. When the ladder applied it, the entry takes its new absolute
level, and otherwise the change is deferred behind the entry (section 6.1),
so no change reads a level that only the entry holds. An entry whose level
has emptied is dropped when its key lies outside the window. No entry waits
more than 64 cycles in which its side may drain and no slide context moves
levels once its key has a store, which the scheduler's checker asserts. From the cycle an entry is chosen for
the overflow store until its insert has landed there, ``held_slide_ovf_pending``
is set for its side, and a worse fast slide of that side waits for it. The
insert also holds off a fast slide of its side for two cycles, like a drain.

Each side counts its live levels from the ladder results and from the store
results of changes below the ladder. A side's anchor is released in the S+5 of
the event that brings the count to 0, and an event in S+3 in that cycle
already sees the side without an anchor.

Anchor Sliding
==============

Every committed event and append pass gives its side's new top to the slide
unit (``sdw_sched_slide``) in S+4. In S+5 the unit compares the top *T* with
the guard band of the side's reference anchor and forms the target
*A'* = floor64(*T*) - 320 and the mask of leaf words that change hands. The
reference anchor is the anchor the side will hold once every slide decided
before this pass has been made, so each event is checked against the anchor
left by the events before it. It is taken from the sources listed in the
table below, the last that applies winning.

=======================================  ======================================
Condition                                Reference anchor
=======================================  ======================================
Default                                  Anchor register
Slide waiting for the engine, plan live  Decided target of that slide
Anchor switch in this cycle              Switch key
Slide held back behind the engine        Its decided target
Slide of the side decided in this cycle  Its target
=======================================  ======================================

In S+6 the unit takes the fast path or hands the target to the move engine
(``sdw_sched_move``). The fast path switches the anchor at the end of S+7,
and the event's record leaves on time. The fast path needs nothing to move.
Its checks are listed in the table below.

==================  =========================================================
Check               Rule
==================  =========================================================
Better slide        Every leaving word has summary bit 0
Worse slide         The side has no overflow level and no held write of the
                    side is on its way to the overflow store
Changes in flight   Event pass: every change with dcount +1 of the trigger
                    and of the side's event in S+4 belongs to the same store
                    under *A* and *A'*, or is held. Append pass: no event of
                    the book is between its start and its last store
                    write
Held writes         No held write of the side was drained in the last two
                    cycles
Engine              The side has no slide waiting for the engine, in it or
                    held back behind it, and no switch in this cycle
==================  =========================================================

A slow slide stores its target as the side's plan. A further slide of the
same side decided before the engine has taken the plan replaces the target,
so the engine makes both anchor moves at once. A context does not take the
plan in a cycle in which its side is requested, because the request
replaces the plan at the end of that cycle. A slide decided after the
engine has taken the plan waits in the side's own held-back slot, where a
later decision replaces it, and is handed to the engine once the engine
lets the side go. Held-back slides of several sides are handed over one per
cycle, lowest side first, in cycles that no new slow slide uses. A plan or
a held-back slide becomes void when its side loses its anchor, and the
engine then leaves the side alone.

The move engine takes every other slide. It has four slide contexts, so up to
four sides move levels at once, one context per side. Each cycle the lowest
side that waits, including the side of a slow decision in that cycle, goes to
the lowest idle context, so a slide can start in the cycle of its decision.
Events of the book keep starting (section 6.1). A context waits until no
change of its side placed without the side's current target is between S+3
and S+6, and no held write of the side was drained in the last two cycles. It
then kills the side's refill contexts and plans the move from the anchor
register to the side's plan. The contexts use the store, find-next and the
overflow store only in cycles that events leave. Each shared port goes to the
lowest context that asks, and engine searches go ahead of refill searches.
Engine reads give way to the next refill read of a side with 32 ladder levels
or fewer.

A better slide lists the leaving levels by find-next against the old anchor,
up to four per search. The reads of a batch go out one per granted cycle, and
each level read is inserted into the overflow store in a later cycle while
the next reads proceed, shallowest first. The next search starts once the
batch is inserted, and the summary bits of the leaving words are cleared after
the last batch. While the overflow store has fewer than 32 free entries, the
inserts go one at a time. When such an insert finds the store full, the
shallowest level spilled by this slide is taken back out and lost and the
insert is retried, so the deepest levels are kept. A worse slide clears the
summary bits of the reused words first, then takes the side's overflow levels
in (*A* + 4,095, *A'* + 4,095] with up to four takes open and writes each
level into the level store through slot B. The anchor switches once every
insert and take has returned and every write has left. A lost level makes the
book stale, and the next record of the book carries ERR_OVF_FULL.

CNT_SLIDE counts every decided slide once. A fast slide and an engine run
that moves the anchor count with the switch. An engine run that finds the
plan void or equal to the anchor counts when it lets the side go, and a slide
replaced by a later one counts in the next cycle that no switch uses.

The record of an event that starts a better slide is parked when the
overflow occupancy plus the side's levels outside the overflow store exceeds
192 (the store's 256 entries less a margin of 64), one cycle before the
trigger. A spill can then fill the store, and a level it loses is reported in
that record. The margin covers levels created by events of other books while
the slide waits. The park buffer holds 16 records. A record of a book that
already has one parked joins the buffer behind it, and the buffer sends its
head once the book has no slide pending, in a cycle that no direct record
uses. When a lost level finds no parked record, the next record of the book
carries the error. A clear's record never carries that mark, and the clear
drops it, because the lost level belonged to the old book.

A book is also blocked while one of its sides has fewer than 4 ladder levels,
an unfinished refill and more levels than its ladder holds. The refill fetches
those levels from either store. The block keeps a drain through levels that a
slide has just restored, or through overflow levels, from outrunning the
refill.

A side whose window empties while the overflow store still holds levels of
it slides to its first overflow level in two ways. When the ladder already
holds that level, the event that removes the last window level leaves it as
the new top, which triggers the slide. Otherwise the refill appends it from
the overflow store, and the top that the append pass reports triggers the
slide through the move engine.

Events During a Slide
---------------------

From the cycle after a slide is handed to the move engine until its side is
free again, the side is sliding for S+3, and its plan *P* (the target the
engine will move to) is visible there. Each change of a sliding side is placed
against both the anchor *A* and *P*. A change whose key belongs to the same
store under *A* and *P* is placed as usual, because the engine moves only
words that change hands, and the level store address never depends on the
anchor. A change whose store differs under *A* and *P* is a moving change, and
its store part is held or deferred as the table below shows.

=================================================  ===============================
Moving change                                      Store part
=================================================  ===============================
Applied by the ladder, overflow under *P* only     Deferred (delta)
Applied by the ladder, overflow under *A* only     Deferred (delta)
Other changes applied by the ladder                Held write (absolute level)
Below the ladder                                   Deferred (delta), record parked
Any change of a key already deferred               Deferred (delta)
=================================================  ===============================

Here "only" means that the key lies in the window under the other anchor. A
change whose key lies in the overflow store under one anchor and in the
window under the other may have a copy there (the spill's copy, or the level a
restore has not taken yet) that an absolute write would duplicate or leave
behind, so it is deferred. A key better than the window under either anchor is
held. Such a level cannot have existed when the slide was decided, because it
would have been the touch, so it has no copy, and a delta applied before the
move would find no level to change. A held write of a moving change therefore
never has a stored copy. Held writes of
moving changes that arrive while the context moves land once it has let the
side go and the anchor covers the key, which re-checks them against *A'*.

Deferred changes wait in order in a queue of 16 entries holding the side, key,
dqty and dcount, and, for a change below the ladder, the park entry and
change index of its record. The event's record is parked with that change
marked unfinished, and later records of its book join the park buffer behind
it. A book with an unfinished record is blocked at ingress until its queue
entries are applied. A deferred change applied by the ladder blocks nothing.

The queue applies its head whenever no context moves the levels of the
head's side, the side's anchor is settled, and no held write of the head's
key waits. A key in the window is read, changed and written through slot B in
an even cycle that events and restores leave, and a deeper key is changed by
an overflow update in a cycle that events and the engine leave on that port.
A change issued in the last two cycles holds off a fast slide and a context
plan of its side, like a held drain. Placement never defers a key better
than the window, and a head whose key is better than the window when it is
applied is dropped. The checker ``dropped_head_leaves_no_level`` asserts that
such a drop leaves no level behind. The level store and the overflow
update ignore a change of an absent level that does not create it (the level
a full store took back from a spill). The level after the change is written
into the parked record, and a wrap or a full overflow store marks that record
and makes the book stale. A deferred change with no record that loses its
level is reported like a level lost by a spill.

The stores lag the ladder while a side has held or deferred changes, so a
refill must not read them then. A held or deferred change kills the refills
of its side in flight, and no refill of a side starts while it has a deferred
change or a held write with a store location. Snapshot steps wait while the
side has deferred changes.

A sliding side refills only from the keys that both its anchor *A* and its
plan *P* keep in the window, [max(*A*, *P*), min(*A*, *P*) + 4,095]. The
limit is taken one cycle after the hand-over to the engine, and no search of
the side starts in a cycle that kills its refills. A search bounded this way
stops at the limit without the exhausted flag and never continues into the
overflow store, and once such a search comes back empty the side searches
again only after an event creates a level past that point. Levels in the
restore or spill range and in the overflow store wait for the slide to end.

A context plans only once no change of its side placed without knowing the
side's current target is between S+3 and S+6, and no deferred change of its
side waits. An event in S+3 to S+6 of the side, or a clear of its book, in the
cycle the engine is given a target or a replacement target counts as such, and
so does an event placed while the side was not sliding. While a context waits
for deferred changes of its side, the book is blocked at ingress, so the
queue drains. The engine therefore moves levels with every earlier change
applied, and later changes keep out of the words it moves.

Records wait only in the park buffer, which has 16 entries. A book with a
parked record is blocked at ingress, so only its events already started can
follow that record. Every book is blocked while the park buffer or the
deferred queue would have fewer than 6 free entries after this cycle, for the
same reason as the held-write buffer.

A book is also blocked while a better slide of one of its sides is with the
engine and the overflow occupancy plus the side's levels outside the overflow
store plus 6 exceeds 256. The spill could then fill the store, and the book's
own creations must not take entries ahead of it.

The slide unit keeps one held-back slide for all sides, and only a side whose
context moves can need it. A pass of a moving side whose top leaves the guard
band of the plan is taken to need it until that context ends. Meanwhile, and
while two or more sides move, the books of the other moving sides are blocked
and no other context plans, so that a second side does not decide a further
slide. Events already started can still do so.

A clear of a book with a sliding side cancels the rest of that slide. From
S+4 of the clear until the side is free, the engine's level store writes and
summary clears for the side are dropped, its overflow operations are turned
into takes of an empty range, and its switch and lost levels are ignored, so
the engine leaves the cleared book alone. The side loses its anchor with the
clear as usual, while the slide unit still sees the old anchor and gets no
passes of the side, so its plan stays the target the engine runs to and no
event placed after the clear starts a slide against it. The book is blocked
at ingress from the clear's S+3 until the side is free. Deferred changes of
the book are dropped at the clear and their parked records are released as
they stand.

The slide checker (``slide_never_lost``) forgets the last top of both sides
of a book at the end of its clear's S+4 and holds none until the side's next
pass. A side whose slide the clear cancelled still shows its old anchor to
the slide unit and loses the switch of that slide, so a top from before the
clear would otherwise be checked against an anchor that no longer applies.

A side that events empty while it slides, or while it has held or deferred
changes, keeps its anchor, because the engine and those changes are placed
against it. Its book is blocked at ingress, and the anchor is released once
the side is free, has no held or deferred change, and is still empty. The first level created
on the side after it emptied moves the anchor to floor64(*k*) - 320, as for a
side without an anchor, and the slide unit leaves that move out of
CNT_SLIDE.

Nothing is lost. Every store part goes to exactly one of the store under *A*,
the held-write buffer or the deferred queue. A store part placed under *A* is
in a word that no engine of its side moves, or was placed before the engine
planned, and the context waits for it. Held parts land only after the engine
has let the side go, deferred parts before the side's next engine run and in
the order of their events, and the three buffers never overflow because of
their ingress credits.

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

An insert that finds the overflow store full loses its level, and the
engine reports it on ``move_sched_lost_valid`` in the cycle after the
result, which is never later than the slide's done. Later inserts of the
slide keep going, so the deepest levels are the ones kept while the store
has room.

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
pass, the overflow changes of the event, the event record stages and the
choice between level store, held write and deferred change in S+4. The rest
of the scheduler is placed in the units listed in the table below, each
instantiated directly in ``sdw_sched``. The refill engine contains its eight
refill contexts (``sdw_sched_refill_ctx``), and the move engine its four slide
contexts (``sdw_sched_move_ctx``).

==============  ======================  =========================================
Instance        Module                  Content
==============  ======================  =========================================
u_refill        sdw_sched_refill        Refill engine
u_locate        sdw_sched_locate        Store location of the changes in S+3
u_slots         sdw_sched_slots         Level store slots A and B in S+4
u_held          sdw_sched_held          Held-write buffer
u_overflow      sdw_sched_overflow      Overflow port owners, levels per side
u_result        sdw_sched_result        Store results in the record, S+5, S+6
u_park          sdw_sched_park          Park buffer of records
u_total         sdw_sched_total         Live levels per side, release when empty
u_stale         sdw_sched_stale         Stale flags and requests to ingress
u_slide         sdw_sched_slide         Slide trigger and fast path
u_move          sdw_sched_move          Move engine
u_block         sdw_sched_block         Ingress blocks and credits
u_placed        sdw_sched_placed        Changes placed without the target, slides
                                        cancelled by a clear
u_defer         sdw_sched_defer         Deferred-change queue
u_search        sdw_sched_search        Find-next and level read port sharing
u_anchor        sdw_sched_anchor        Anchor registers, anchor in S+3, late
                                        release
==============  ======================  =========================================
