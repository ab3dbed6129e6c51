==========================================
Sandalwood-OBB Order-Book Builder
==========================================

.. sectnum::

Design
======

Sandalwood-OBB builds 16 market-by-order books from one stream of normalized
exchange events and publishes one event record per event. Each record carries
the top of book after the event and the price levels the event changed. The
block holds up to 32,768 live orders, keeps the best 34 levels of every book
side in a register ladder (32 published plus 2 reserve), and keeps every level
within a 4,096-tick window of each side in SRAM.

The block has one clock (``clk``, 400 MHz) and one active-low asynchronous
reset (``rst_n``). All ports are synchronous to ``clk``.

.. code-block:: text

   s_axis --> ingress --> ordtab --> sched/ladder/deep --> egress --> m_axis
              seq, stale,  order      level pipeline        records
              epoch        table
   APB ----> regs (control, status, stale bits, errors, counters, irq)

Ports
=====

The ports are listed in the table below.

==================  =====  =====  ================================================
Port                Dir    Width  Description
==================  =====  =====  ================================================
clk                 in     1      Core clock
rst_n               in     1      Asynchronous reset, active low
s_axis_tvalid       in     1      Input event beat valid
s_axis_tready       out    1      Input event beat ready
s_axis_tdata        in     256    Input event beat
m_axis_tvalid       out    1      Output record beat valid
m_axis_tready       in     1      Output record beat ready
m_axis_tdata        out    256    Output record beat
m_axis_tlast        out    1      Last beat of a record
psel                in     1      APB select
penable             in     1      APB enable
pwrite              in     1      APB write
paddr               in     12     APB byte address
pwdata              in     32     APB write data
pstrb               in     4      APB write strobes
pprot               in     3      APB protection (ignored)
pready              out    1      APB ready
prdata              out    32     APB read data
pslverr             out    1      APB error
irq                 out    1      Interrupt, level, active high
==================  =====  =====  ================================================

The input carries no TLAST. Every input beat is one event. Every output record
is one packet of one or two beats with TLAST on its last beat.

Input Event
===========

Beat Layout
-----------

Every event is one 256-bit beat with the fields in the table below. Reserved
bits are ignored.

===========  =========  =======================================================
Bits         Field      Description
===========  =========  =======================================================
2:0          type       Event type, see the next table
7:3          reserved
11:8         book       Book number, 0 to 15
15:12        reserved
16           side       0 bid, 1 ask; used by add only
31:17        reserved
95:32        order_id   Order ID
127:96       price      Signed absolute price in ticks
159:128      quantity   New size for add and modify, traded size for execute
191:160      sequence   Per-book sequence number
255:192      timestamp  Exchange timestamp, copied to the record
===========  =========  =======================================================

The type encoding is given in the table below.

=====  =========  =================================================
Code   Type       Fields used
=====  =========  =================================================
1      add        book, side, order_id, price, quantity, sequence
2      modify     book, order_id, price, quantity, sequence
3      delete     book, order_id, sequence
4      execute    book, order_id, quantity, sequence
5      clear      book
0,6,7  undefined  book, sequence
=====  =========  =================================================

A modify gives the order's new price and new quantity and keeps its side.
Delete and execute take side and price from the order table.

Flow Control
------------

The block starts at most one event every 2 cycles, on cycles of even phase of
an internal free-running phase bit. The beat to start in an even cycle is
chosen in the odd cycle before it. A beat accepted in cycle *a* starts in
cycle *a* + 1 or *a* + 2 unless one of the delays in the last table of this
section applies to it. ``s_axis_tready`` is driven from a flop and is high in
a cycle only when a beat accepted in that cycle can start within two cycles.
A source that sends at most one beat every 2 cycles is therefore not held off
by this rule, whatever its phase, and a faster burst sees ``s_axis_tready``
low until the waiting beat has started. ``s_axis_tready`` is low while
``rst_n`` is low and during post-reset initialization (section 9).

An event is started only when the output queue can take its whole record, so
output backpressure reaches the input as ``s_axis_tready`` low. No event is
lost or duplicated because of backpressure.

Events of every book keep starting while a book slides its anchor, and each
passes the order table in acceptance order. Events stopped by their own
book's slide wait in a buffer of 32 events in the level pipeline (section
5.7). No event starts while that buffer could be filled by the events already
started, and ``s_axis_tready`` then falls by the rule above. A waiting event
gives back the output queue room taken at its start and takes it again when
it applies, so waiting events do not reduce the room that new starts need.

A book is held back while one of its sides has fewer than 4 ladder levels, an
unfinished refill and more levels than its ladder holds. A held-back book's
beats wait in a hold buffer of 8 beats shared by all books, and events of
other books keep starting. Once a beat of a book waits there, every later beat
of that book waits behind it, so the events of each book start in the order of
their beats. A beat accepted for another book keeps its start slot. The
oldest held beat of a book that may start again takes the next start slot
that no accepted beat needs. When accepted beats fill every slot,
``s_axis_tready`` is low for the two cycles before the next slot, which then
goes to the held beat, so startable held beats take at least every second
slot. The sequence check, stale flag, epoch and clear wait are applied to a
held beat when it starts. A beat at the head of the input that can neither
start nor enter the full hold buffer stops the input.

A start slot held for a refill (section 11.3) and a nearly full wait buffer
block every book. Such a block holds start slots, not a book, so no beat
enters the hold buffer because of it.

The table below lists the only cases in which an accepted beat can start
later than *a* + 2.

==============================================  ==============================
Case                                            Beats that can start later
==============================================  ==============================
In the odd cycle that chooses a start, the      That beat
beat's book is held back, has beats in the
hold buffer, or is blocked with every book
In an even cycle with beats waiting, output     Every waiting beat and a beat
room is short, initialization is not done or    accepted in that cycle
a clear waits for the scrubber
The chosen input beat's start is refused in     Every waiting beat and a beat
its even cycle because its book was blocked     accepted in that cycle
after the choice
==============================================  ==============================

Output Records
==============

Every accepted beat yields exactly one event record. An event record is one
beat (top of book) or two beats (top of book, then level delta). Records of one
book leave in the order their beats were accepted. Records of different books
may leave in any order relative to each other, so a consumer must order by
book. The snapshot records of section 4.3 share the stream.

Top-of-Book Beat
----------------

Beat 0 of every event record has the layout in the table below. Prices are
absolute signed ticks.

========  ============  =========================================================
Bits      Field         Description
========  ============  =========================================================
2:0       kind          1 (top of book)
5:3       event_type    Type field of the event beat
6         side          Event side (section 5.4)
10:7      book          Book number
11        stale         Book is stale after this event
12        crossed       Both sides valid and bid_price >= ask_price
13        rejected      Event was dropped and changed nothing
14        bid_valid     Bid side has a level
15        ask_valid     Ask side has a level
31:16     best_count    Order count of the event side's best level, 0 if none
63:32     sequence      Sequence field of the event beat
127:64    timestamp     Timestamp field of the event beat
159:128   bid_price     Best bid price, 0 when bid_valid is 0
191:160   bid_qty       Best bid quantity, 0 when bid_valid is 0
223:192   ask_price     Best ask price, 0 when ask_valid is 0
255:224   ask_qty       Best ask quantity, 0 when ask_valid is 0
========  ============  =========================================================

The top of book is the state after the event. A rejected event reports the
book as it stands. A clear reports both sides empty.

Level-Delta Beat
----------------

Beat 1 is present when an applied event changed a level other than the event
side's best level after the event. Its layout is given in the table below.

========  ============  =========================================================
Bits      Field         Description
========  ============  =========================================================
2:0       kind          2 (level delta)
4:3       num_levels    1 or 2
5         side          Event side
9:6       book          Book number
31:10     reserved      0
63:32     sequence      Sequence field of the event beat
95:64     price0        Price of the first changed level
127:96    qty0          Its quantity after the event, 0 if the level is gone
143:128   count0        Its order count after the event, 0 if the level is gone
159:144   reserved      0
191:160   price1        Second changed level, as above; 0 when num_levels is 1
223:192   qty1
239:224   count1
255:240   reserved      0
========  ============  =========================================================

An event changes one level, or two for a modify that changes the price. The
delta lists the changed levels in the order of section 5.3 (the old price of a
modify first) and leaves out the level whose price equals the event side's best
price after the event, because beat 0 carries it in full. An add, an execute or
a delete at the touch that leaves the level in place therefore yields one beat.
An event that empties the best level yields two, the second naming the emptied
level with quantity and count 0.

Snapshot Records
----------------

A snapshot walks one book and sends one record per level from the touch
outward, bids then asks, between a begin and an end record. Each snapshot
record is one beat with TLAST set. The layouts are given in the table below.

==========  ========  ===========  =============================================
Kind        Bits      Field        Description
==========  ========  ===========  =============================================
3 begin     2:0       kind         3
            10:7      book
            63:32     sequence     Sequence of the book's last event record
                                   before it in the stream
4 level     2:0       kind         4
            6         side
            10:7      book
            31:16     count        Order count
            63:32     price
            95:64     qty
            111:96    index        Position from the touch, 0 first
5 end       2:0       kind         5
            10:7      book
            63:32     sequence     Sequence of the book's last event record
                                   before it in the stream
            111:96    bid_levels   Number of bid level records sent
            127:112   ask_levels   Number of ask level records sent
==========  ========  ===========  =============================================

All other bits are 0.

Event Processing
================

Checks
------

Each event goes through the checks below, in order. The first that applies
decides the event.

1. A clear is always applied (section 5.5).
2. An event of a stale book is dropped: ``rejected`` and ``stale`` are set.
3. The sequence is checked. The first event of a book after reset or after a
   clear arms the book with its own sequence. Afterwards each event must carry
   the previous event's sequence plus one (modulo 2^32). A mismatch is a gap:
   the event is dropped, the book becomes stale and ERR_SEQ_GAP counts. Every
   non-clear event that passes this check advances the expected sequence,
   including one dropped by a later check.
4. An undefined type is dropped and counted as ERR_TYPE. The book stays valid.
5. The order-table checks of section 5.2 and the window check of section 5.6.

Order Table
-----------

Orders are keyed by book and order ID. An add of an order ID that is live in
the same book is dropped with ERR_DUP_ADD. A modify, delete or execute of an
order ID that is not live is dropped with ERR_UNKNOWN. An add or modify with
quantity 0, and an execute with quantity 0, is dropped with ERR_ZERO_QTY. Each
of these makes the book stale.

An execute of more than the remaining quantity removes the order, applies the
remaining quantity to the level, and makes the book stale with ERR_OVER_EXEC.
This event is applied, so ``rejected`` is 0.

The order-table checks apply in this order: unknown order ID or duplicate add,
then zero quantity, then a full stash. An add or modify that passes them and
is then dropped by the window check (section 5.6) still leaves its entry in the
table. Its book is stale by then, so the entry counts as free.

The table is two halves of 8,192 sets of four ways, plus a 16-entry stash.
Each order may live in one set of each half or in the stash. The candidate set
in half 0 is ``h0`` and in half 1 is ``h1``, computed from the book *b* and the
order ID *x* as follows (``^`` is XOR, ``{}`` concatenation, indices are bit
positions)::

   fold(v) = v[12:0] ^ v[25:13] ^ v[38:26] ^ v[51:39] ^ {0, v[63:52]}
   h0      = fold(x) ^ {b[3:0], 9'b0}
   m       = x ^ (x << 23) ^ (x >> 17)              (64-bit shifts)
   h1      = fold(m) ^ {b[0], b[1], b[2], b[3], 9'b0} ^ 13'h1A5B

A way or stash entry is live when it is valid, its epoch equals its book's
current epoch (section 5.5) and its book is not stale. The entries of a stale
book are therefore free for other books, as those of an old epoch are. A book
made stale by ingress or by the order table counts as stale for every event
accepted after the one that raised the error. A book made stale by the level
pipeline (ERR_OVF_FULL, ERR_QTY_OVF) counts as stale from a cycle that depends
on timing, so an add of another book accepted after the cause but before the
book's STALE bit is set may still see its entries as live. A test that fills
the table does not raise those errors at the same time. An add is placed in the
candidate set with fewer live ways, in half 0 on a tie, in its lowest-numbered
free way. When both candidate sets are full it goes to the lowest-numbered free
stash entry. When the stash is also full the add is dropped, the book becomes
stale and the sticky ERR_STASH_FULL is set. An order keeps its place until it
is deleted, fully executed or its book is cleared, including across modifies.

Level Changes
-------------

Each applied event changes one or two levels of the order's side. A level's
quantity is the sum of its live orders' quantities and its count is their
number. The changes are listed in the table below for an order of quantity
*q* at price *p*.

=================================  ============================================
Event                              Changes, in order
=================================  ============================================
add of *q'* at *p'*                level *p'*: quantity + *q'*, count + 1
modify to *q'* at *p' = p*         level *p*: quantity + *q'* - *q*
modify to *q'* at *p'* != *p*      level *p*: quantity - *q*, count - 1;
                                   then level *p'*: quantity + *q'*, count + 1
delete                             level *p*: quantity - *q*, count - 1
execute of *e* < *q*               level *p*: quantity - *e*
execute of *e* >= *q*              level *p*: quantity - *q*, count - 1
=================================  ============================================

A level exists while its count is above 0. A level holds at most 65,535
orders, because its count field is 16 bits. If a level's quantity would exceed
2^32 - 1 the quantity wraps modulo 2^32, the event is applied, and the book
becomes stale with the sticky ERR_QTY_OVF.

Event Side
----------

The ``side`` field of an event record is the beat's side for an add, the
order's side for a modify, delete or execute that found its order, and the
beat's side otherwise. For a modify, delete or execute dropped by check 2 or 3
of section 5.1, side and best_count may follow the beat's side or the order's.

Clear
-----

A clear empties both sides of its book, forgets every order of the book,
clears the book's stale flag, and disarms its sequence check. It increments
the book's 4-bit epoch, so every way of the book becomes free at once. Events
of the book that follow the clear see the empty book. The clear's own record
has both sides invalid, ``best_count`` 0, and ``stale`` and ``rejected`` 0.

Window
------

Inside the block a price is turned into a 33-bit signed key in which a smaller
key is a better price: an ask's key is its price and a bid's key is minus its
price. Each book side has a window of 4,096 keys starting at its anchor *A*, a
multiple of 64. Levels inside the window are held in SRAM. A side with no
level has no anchor. The first level created on a side with no anchor sets
*A* = floor64(*k*) - 320, where *k* is that level's key and floor64 rounds
down to a multiple of 64. A side that becomes empty after an event loses its
anchor.

Every key an event would change is placed against its side's anchor as it
stands before the event. A key deeper than *A* + 4,095 is held in the overflow
store (section 5.8). A key better than *A* can only be a new best level, and
the slide that the event starts brings it into the window (section 5.7).

Anchor Sliding
--------------

The touch *T* of a side is its best key. After every applied event, a side
whose touch lies outside the guard band [*A* + 256, *A* + 511] slides its
anchor to *A'* = floor64(*T*) - 320. Levels that leave the window are moved to the
overflow store and overflow levels that enter it are moved into SRAM. A slide
can move the anchor by any multiple of 64, including more than a whole window.
A side whose window holds no level while the overflow store still holds some
slides to its first overflow level.

Because the touch is the side's best level, every key better than the window
is empty, and the overflow store holds only levels deeper than the window of
their side. An event may change a key deeper than the window: it updates or
creates that level in the overflow store. ERR_WINDOW is then never raised.

Slides change no record. Where a level is held is visible only through
OVF_LEVEL, CNT_SLIDE, ERR_OVF_FULL and latency. The event that triggers a
slide keeps the latency bound of section 11.1, and so does every event of
another book.

A slide that moves no level switches the anchor at once and delays no event.
The next event of its book is placed against *A'*. A slide moves levels in
the cases listed in the table below, which the block decides in the cycle
after the trigger's ladder pass.

==============  ==========================================================
Slide           Taken as moving levels when
==============  ==========================================================
Better          A leaf word that leaves the window holds a level, or the
                trigger or the event of its book before it creates a
                level in such a word, or the trigger creates a level
                better than *A*
Worse           The side's lower bound of its best overflow key is at or
                below *A'* + 4,095, or the trigger creates an overflow
                level
==============  ==========================================================

The lower bound falls with every overflow level the side gains and is
raised again only by a clear of the book or by a refill search that returns
the side's first overflow level. A worse slide can therefore be taken as
moving although the side's overflow levels in the arriving range have gone
since, and the records are then correct but late.

A slide that moves levels stops its book after the order table. From the
trigger's next cycle until the slide ends, every event of the book that
reaches the level pipeline is stopped before it changes a level, a store or a
counter. Clears, rejected events and events of a stale book are stopped the
same way, and so is every later event of the book while earlier ones wait.
The stopped events wait in a buffer of 32 events shared by all books. Each
applies no earlier than the cycle after its book's slide ends and before any
later event of its book, and not while its book is held back by the rule of
section 3.2. It applies in an event ladder cycle that no started
event uses, or in the cycle of a started event of its own book, which then
waits behind it. Its record therefore leaves in output cycles that other
records leave, and its latency depends on traffic. A stopped event that
triggers a slide that moves levels stops its book again. A slide that finds
four slides already running waits to start, and its book is stopped in the
same way.

An event also waits in that buffer, and applies in the same way, when a side
of its book with an empty ladder receives a refilled level in the cycle
before the event's ladder cycle, because the slide that level may start is
decided only then. A side's ladder is empty with levels left only after
deletes that outrun the refill, so this is rare in normal flow.

A side that empties loses its anchor like any other side. The first level
created on it afterwards sets A = floor64(k) - 320, and CNT_SLIDE does not
count this.

Overflow Store
--------------

The overflow store holds 256 levels shared by all book sides. Its occupancy is
the number of levels, over all books, whose key lies deeper than their side's
window after each event. An event that needs a new overflow entry when all 256
are in use, whether for a level it creates or for a level its slide moves out
of the window, sets the sticky ERR_OVF_FULL and makes its book stale. The
level that found no entry is lost, and the stale book keeps its other entries
until it is cleared. A slide moves levels out deepest first, so the shallowest
levels are the ones lost. A level the event itself creates and loses is
listed in the event's delta with quantity and count 0, and the event counts as
applied. Entries are counted against the anchor as it stands before the event,
and a modify frees its old level's entry before its new level takes one.
CNT_SLIDE counts anchor moves, not the setting or loss of an anchor. A clear
removes every overflow entry of its book. Another book is never changed.

A level lost by a slide belongs to the slide's trigger, whose record has
already left. The slide itself raises ERR_OVF_FULL: the bit is set and
CNT_ERR[8] counts once for each slide that loses a level, no later than the
end of the cycle in which the slide ends, so a read in any later cycle sees
it, whatever the book's next event is and whether one comes. When that update
meets a record of ERR_OVF_FULL in one cycle, the counter counts both. The book
becomes stale under the trigger's epoch, so the next record of the book after
the slide has the stale flag and is dropped as an event of a stale book,
raising no error. A clear accepted behind the trigger is the exception. Its
record carries no stale flag and the book is valid after it, while the slide's
error stays counted.

When spills of one book and changes of other books meet on the last free
entries, which of them finds the store full is not specified. A test that
fills the store drives one book at a time.

Stale Books
-----------

After the event that made it stale and that event's own slide, a stale book
changes nothing until a clear. Errors found in any unit apply to the event that
raised them and to every later event of the book, in the order of acceptance.
An event stopped by its book's slide is checked against the book's stale state
when it applies, so an error found while it waited drops it.

Epoch Reuse
-----------

The epoch is 4 bits, so a book's 17th clear would reuse the epoch of its first.
A background scrubber therefore sweeps both halves of the order table in
parallel, using the table slots that events leave. It reads each set and
rewrites a set that holds a way of an old epoch with that way invalidated. A
set without such a way is only read. An event write to a set between its scrub
read and its scrub write cancels the scrub write, because the event write
itself invalidates old ways, and the set counts as scrubbed.

For each book the scrubber records the book's epoch in the cycle a pass starts.
Once the pass completes, that value becomes the book's oldest possible epoch
*o*. Initialization after reset counts as a completed pass that recorded 0 for
every book. A clear that would move its book's epoch to *o* waits at the head
of the input: ``s_axis_tready`` is low from the second cycle of the wait, at
most one beat is accepted behind the clear, and STATUS.CLEAR_WAIT is high. The
wait ends when a later pass completes, and with no events starting, a pass
takes at most 16,387 cycles. A clear waits only when its book has been cleared
15 times since the start of the last completed pass. A clear frees its book's
stash entries at once, so only the sets need the scrubber. SCRUB_STATUS counts
completed scrubber passes, not initialization.

The pass times measured by the order-table unit test are given in the table
below.

==============================================  ======================
Traffic                                         Cycles per pass
==============================================  ======================
One event every 2 cycles, half of them writing  25,320 to 26,940
One event every 2 cycles, every one writing     49,884 to 54,444
No events                                       8,196 to 8,762
==============================================  ======================

Snapshot Walk
=============

Operation
---------

Software starts a snapshot of one book by writing SNAP_CTRL with the book and
the start bit. The block then sends SNAP_BEGIN, one SNAP_LEVEL per level of
the bid side from the touch outward, the same for the ask side, and SNAP_END.
The walk never holds an event. Events of every book, the walked book
included, keep starting at the full input rate while it runs.

The walk keeps a cursor for the side it walks, which is the last key it read.
It searches the side's window with find-next from the cursor (from the anchor
while the cursor lies before the window), reads each level found, and then
searches the overflow store from the cursor in the same way. Searches and
reads use only cycles that events, refills and slides leave free. The first
search follows SNAP_BEGIN in the stream by at least 4 cycles.

The walk issues no search or read while a slide of the walked side is pending
or running, because the slide moves levels between the stores. Such a wait
holds no event. A search or read that a slide or an anchor change meets while
it is in flight is discarded, and the walk continues from its cursor once the
side is settled again.

Each level read becomes a pending walk record. It is dropped when an event
record of the book that names the level is queued between the read and the
walk record, because that event record carries the level itself. A pending
record is queued only after every event of the book that had started before
the read has queued its record, so every event the read saw is in the stream
ahead of the walk record. SNAP_END waits in the same way for the events of
the book in flight when it is formed, because the walk may have seen their
store writes. A clear of the walked book drops every pending record. A
dropped record is not counted in the index.

Record Rules
------------

Each SNAP_LEVEL gives the level's quantity and count as they stand at that
point of the stream, after every event of the book whose record precedes it.
Within a side the walk sends levels in strictly increasing key order, from
the best price outward. A level that exists from SNAP_BEGIN to SNAP_END
without change is sent exactly once. A level created, changed or removed
during the walk may be sent or not, and a consumer that applies every record
of the book in stream order (level records and event records alike, each
setting the named level to the given value) holds the exact book after
SNAP_END. The index field counts the SNAP_LEVEL records already sent for that
side in this walk. The sequence field of SNAP_BEGIN and SNAP_END is the
sequence of the book's last event record before it in the stream, or 0 if
there is none since reset. The walk sends nothing for levels that do not
exist, so a walk of an empty book is SNAP_BEGIN and SNAP_END.

The figures of the walk are given in the table below.

==================================================  ===========
Figure                                              Value
==================================================  ===========
Pending walk records, at most                       4
Cycles from SNAP_BEGIN to first search, at least    4
Cycles a walk record waits before it is forced      16
==================================================  ===========

Output Priority
---------------

A walk record is one beat and enters the output queue only in a cycle in
which no event record is queued. An event start, the replay of a waiting
event and a walk record can take output room in one cycle, and together they
never take more than the free beats, so a walk record never takes room that
a started or replayed event holds. A walk record normally waits until the
queue holds at most one beat and room is left for a start and a replay in the
same cycle, so with ``m_axis_tready`` high it delays no event record. A walk
record that has waited 16 cycles while ``m_axis_tready`` was low in at least
one of those cycles takes the next beat that the start and the replay of its
cycle leave free instead. From the cycle after it is forced until it is
queued, the room offered to the input and to replays keeps one beat back for
it. Each forced record can delay later event records by one cycle. While
``m_axis_tready`` stays high no walk record is forced, so the walk then
advances only in free output slots and takes as long as the traffic requires.

The walk holds no event at the input.

Ending a Walk
-------------

Only one walk runs at a time. A start written while a walk runs sets the sticky
ERR_SNAP_BUSY and is otherwise ignored. A clear of the walked book whose record
is queued after SNAP_BEGIN ends the walk, and the next record of the walk is
SNAP_END. A clear whose record precedes SNAP_BEGIN does not end it. A reset
ends the walk and sends no SNAP_END. A walk has no time limit, because it waits
out every slide of the side it walks.

Errors
======

The errors are listed in the table below. Every error sets its bit in
ERR_STATUS and increments its counter. No error changes another book.

====  ===============  ====================================  =====================
Bit   Name             Case                                  Action
====  ===============  ====================================  =====================
1     ERR_SEQ_GAP      Sequence mismatch                     Dropped, book stale
2     ERR_TYPE         Undefined type                        Dropped
3     ERR_DUP_ADD      Add of a live order ID                Dropped, book stale
4     ERR_UNKNOWN      Modify, delete, execute of no order   Dropped, book stale
5     ERR_ZERO_QTY     Add, modify or execute of quantity 0  Dropped, book stale
6     ERR_OVER_EXEC    Execute above remaining quantity      Order removed, stale
7     ERR_STASH_FULL   Both sets and stash full              Dropped, book stale
8     ERR_OVF_FULL     Overflow store full                   Level dropped, stale
9     ERR_QTY_OVF      Level quantity above 2^32 - 1         Applied, book stale
10    ERR_WINDOW       Never raised (section 5.7)            None
11    ERR_SNAP_BUSY    Snapshot request while one runs       Request ignored
====  ===============  ====================================  =====================

An event of a stale book that is dropped for that reason raises no error.
An event raises at most one error, the first that applies in the order of
section 5.1.

Registers
=========

The APB port is APB4 with 32-bit data. Every register is 32 bits at a
word-aligned byte address. ``pready`` is high in the access phase, so every
access takes two cycles. An access to an unmapped address returns
``pslverr`` high and reads 0. Writes to read-only registers are ignored
without error. Byte strobes apply to every write, including W1C and
COUNTER_CLEAR. An address that is not word-aligned is unmapped. A read
returns the value the register holds in the cycle of the access phase. Unused
bits and write-only registers read 0. The register map is
given in the table below.

========  ===============  ====  ==============================================
Offset    Name             Type  Description
========  ===============  ====  ==============================================
0x000     ID               RO    0x5344_5742
0x004     VERSION          RO    0x0001_0000
0x008     STATUS           RO    [0] INIT_DONE, [1] SNAP_ACTIVE,
                                 [2] CLEAR_WAIT
0x00C     STALE            RO    [15:0] stale flag per book
0x010     ERR_STATUS       W1C   Sticky error bits, bit *n* as in section 7
0x014     IRQ_ENABLE       RW    [11:1] error bits, [16] any stale book
0x018     IRQ_STATUS       RO    ERR_STATUS & IRQ_ENABLE, [16] stale & enable
0x01C     COUNTER_CLEAR    WO    Write 1 to bit 0 to zero every ``CNT_*`` register.
                                 SCRUB_STATUS is not cleared.
0x020     SNAP_CTRL        RW    [3:0] book, [8] start (reads 0)
0x024     SNAP_STATUS      RO    [0] busy, [7:4] book of the last walk
0x028     OVF_LEVEL        RO    [8:0] occupancy, [24:16] high water
0x02C     STASH_LEVEL      RO    [4:0] live entries, [20:16] high water
0x030     SCRUB_STATUS     RO    [15:0] completed scrubber passes
0x034     EPOCH_LO         RO    Epochs of books 0 to 7, 4 bits each
0x038     EPOCH_HI         RO    Epochs of books 8 to 15, 4 bits each
0x040     CNT_EVENTS       RO    Accepted input beats
0x044     CNT_RECORDS      RO    Event records queued for output
0x048     CNT_ADD          RO    Applied adds
0x04C     CNT_MODIFY       RO    Applied modifies
0x050     CNT_DELETE       RO    Applied deletes
0x054     CNT_EXECUTE      RO    Applied executes
0x058     CNT_CLEAR        RO    Clears
0x05C     CNT_REFILL       RO    Refill searches issued
0x060+4n  CNT_ERR[n]       RO    Error counter for bit *n*, *n* = 1 to 11
0x090     CNT_SLIDE        RO    Anchor slides
0x094     CNT_SNAPSHOT     RO    Completed snapshots
========  ===============  ====  ==============================================

Counters are 32 bits and wrap. A high-water field keeps the highest value seen
since reset, and COUNTER_CLEAR leaves it unchanged. The high water of
STASH_LEVEL includes the live count of the same cycle, so it is never below
the live field of the same read. An entry of the stash stops
being live when its order leaves, its book becomes stale or its book is
cleared. An ERR_STATUS bit and its counter are updated when the record of the
event that raised the error is queued, except for a level lost by a slide
(section 5.8). ``irq`` is high while IRQ_STATUS is not 0. When a W1C write and
a new error of the same bit meet in one cycle, the bit stays set. When
COUNTER_CLEAR and an increment meet in one cycle, the counter becomes 0.

A write to SNAP_CTRL stores its book field. When the write also sets the start
bit and no walk is busy, a walk of the book field as it stands after the write
begins, and SNAP_STATUS.BOOK takes that book. SNAP_STATUS.BUSY and
STATUS.SNAP_ACTIVE are the same bit. It is high from the cycle after the start
write through the cycle in which SNAP_END is queued, and CNT_SNAPSHOT counts
once when SNAP_END is queued. A start written while the bit is high sets
ERR_SNAP_BUSY and increments CNT_ERR[11] at the end of the access phase, and
the running walk and SNAP_STATUS.BOOK are unchanged. CNT_SLIDE counts every
anchor move as section 5.8 defines it.

The occupancy field of OVF_LEVEL is the number of overflow entries in use in
the cycle of the read. A modify whose old and new levels both lie deeper than
the window frees the old level's entry a cycle before its new level takes
one, so for that cycle the field can read one below its value before and
after the event. Its high water is taken over one count per book, which changes only when an event
record of that book is queued. At the record of an event, the book's count
becomes the number of its overflow levels after the event's own changes and
after the slides of every earlier event of the book. The event's own slide is
counted at the book's next record, and a clear sets the count to 0 at its
record. Each time an event record is queued, the high water becomes the
larger of its value and the sum of the 16 counts. An entry that an event
takes and its own slide frees again therefore counts until the book's next
record, and entries of a slide whose book is cleared before its next record
never count. The high water can exceed the 256 entries of the store, and the
field then saturates at 511.

Reset and Initialization
========================

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tlast``, ``pready``, ``pslverr`` and ``irq`` are low and every
register holds its reset value (0 except ID and VERSION). ``m_axis_tlast`` is
also low in every other cycle in which ``m_axis_tvalid`` is low. After ``rst_n`` rises the order table writes every set
invalid, which takes 8,192 cycles, then STATUS.INIT_DONE rises and
``s_axis_tready`` rises in the next cycle. APB accesses are served from the
first cycle after reset. Every book starts empty, valid, disarmed and at epoch
0. The level store and leaf bitmap need no initialization.

Reset is asynchronous on assertion and must be released synchronously to
``clk`` by a synchronizer outside the block. A reset in the middle of
traffic drops every event in flight, every beat in the hold buffer and every
record not yet sent.

Shared Resources
================

The table below states the outcome where two requests can meet on one address
or resource.

========================================  ============================================
Requests                                  Outcome
========================================  ============================================
Two events on one order ID                The later event sees the earlier one's table
                                          write, at any distance
Two events on one order-table set         As above, per set
Two events on one level                   The later sees the earlier's result
Event and refill on one book side         The refill's levels reflect every event
                                          accepted before the refill is appended
Clear and refill of one book              The refill is cancelled
Scrubber and event on one table half      Event first, the scrubber takes the slots
                                          events leave
Scrub write and event write on one set    The scrub write is cancelled
ERR_STATUS W1C and a new error            The bit stays set
COUNTER_CLEAR and an increment            The counter becomes 0
APB read and counter increment            The read returns the value before the
                                          increment
Walk read and event of the walked book    The event is not held. A walk record
                                          is dropped when the event's record
                                          names its level and falls between the
                                          read and the walk record (section 6.1)
Walk record and event record in one       The event record is queued and the walk
cycle                                     record waits
Clear of the walked book                  Ends the walk if its record is queued
                                          after SNAP_BEGIN
Slide that moves levels and later         The later events wait and apply in
events of its book                        order after the slide (section 5.7)
Stopped event and started event of        The started event goes first. A
another book on one ladder cycle          stopped event takes a free cycle
Spills and other books' changes on the    Which finds the store full is not
last free overflow entries                specified
========================================  ============================================

Pipeline
========

Stage Plan
----------

An event is started in cycle *S*, of even phase. The stages are listed in the
table below. An event's record reaches ``m_axis`` at *S* + 7, or *S* + 8 for a
modify whose two levels both lie below the ladder, so an event that waits one
cycle to start is published 9 or 10 cycles after its beat was accepted. The
top-level tests measure this from the accepting cycle to the cycle in which
beat 0 is valid.

======  =========  ============================================================
Cycle   Unit       Work
======  =========  ============================================================
S       ingress    Decode, stale and sequence checks, epoch, set hashes
S+1     ordtab     Both halves read, stash compare
S+2     ordtab     Way match, placement, level changes formed; book's ladders
                   selected
S+3     ladder     Window check, compare and shift, new tops
S+4     deep       Level and leaf read for the first change below the ladder,
                   ladder write-back
S+5     deep       Level update; second read for a modify
S+6     egress     Record built and queued
S+7     egress     Beat 0 valid
======  =========  ============================================================

Issue Slots
-----------

Each event uses one ladder pass, in the odd cycle *S* + 3. The even cycles
are left to refills, and later to slides and snapshot steps. A modify that
changes the price makes one ladder pass that removes the old level and inserts
the new one together. The table below gives the store accesses of each event.

=====================  ============  =============  ===========================
Event                  Ladder pass   Level reads    Level and leaf writes
=====================  ============  =============  ===========================
add, delete, execute   1             0 or 1         1
modify, same price     1             0 or 1         1
modify, new price      1             0 to 2         2
clear                  1             0              summary bits only
dropped event          1             0              0
=====================  ============  =============  ===========================

A level read is needed only for a level below the ladder, because the ladder
supplies the old value of every level it holds. An event that empties a
ladder level needs at most one read, which leaves a read slot in its frame for
the refill.

Refill
------

Each book side holds up to 34 levels. The ladder is exact up to a horizon key:
every level at or better than the horizon is in the ladder. While fewer than
34 levels are held and levels may exist below the horizon, the refill searches
the occupancy bitmap after the horizon and appends up to two levels per
search. Level 32 is refilled at once from the reserve, and the reserve within
8 cycles.

A refill reads a level's quantity and count from the level store only for a
side that holds fewer than 34 levels, and at most two levels beyond those the
side lacks. The keys found for a full side are held without their values, so
a full side takes no read cycle of the level store. A dropped event that
carries no level change, such as an undefined type, never delays a refill,
whatever its side bit.

A refill of the ladder reserve waits at most 15 consecutive cycles for a
level store read or an overflow search. When events refuse it for 4 cycles in
a row, the block starts no event in the next start slot, at most once every 9
cycles, and ``s_axis_tready`` can then be low for that slot.
