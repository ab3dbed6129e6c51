======================
Top-Level Test Plan
======================

.. sectnum::

Testbench
=========

The top-level testbench (``dv/tb/tb_top.sv``) drives ``sdw_top`` through its
three ports and checks every output against the C reference model, which is
linked over DPI. The testbench is built with Verilator from random initial
state (``--x-initial unique --x-assign unique``, run with
``+verilator+rand+reset+2``) and with the bound checkers and assertions on.

The parts of the testbench are listed in the table below.

===============  ===============================================================
Part             Function
===============  ===============================================================
Driver           Offers input beats from the model's event generator or from a
                 directed list, at a fixed pace of one beat every 2 cycles, with
                 random gaps, or back to back
Sink             Holds ``m_axis_tready`` high or drives it at random, in
                 stretches of 256 cycles at 10, 50, 85 or 100 percent
Input monitor    Applies every accepted beat to the model and queues the
                 expected record, with its accept cycle, on the queue of its book
Output monitor   Collects each record up to TLAST, pops the head of its book's
                 queue and compares every bit of every beat
APB master       APB4 reads and writes, two cycles per access
Watchdog         Fails a test with no input or output progress for 20,000 cycles
                 while work is pending
===============  ===============================================================

Records of different books may interleave, while records of one book must
leave in acceptance order, so one queue is kept per book. Latency is the cycle
in which beat 0 of a record is first valid minus the cycle in which its input
beat was accepted.

The model runs with anchor sliding and the overflow store on in every test.
After each accepted beat the testbench asks the model which sides of the
event's book slid and how many levels each slide moved to or from overflow.
Slide latency is the cycle in which the design's slide counter pulses for
that book side (``sched_regs_slide`` with ``sched_regs_slide_side`` inside
``sdw_top``) minus the accept cycle of the event after which the model slid
it. Model slides and pulses are matched in order per book side. The build
defines the probe only when ``sdw_top`` has these nets, and a slide test
fails without them.

Common Checks
=============

Every test applies the checks in the table below. A test passes only when all
of them hold and its own criterion in section 3 holds.

======================  =======================================================
Check                   Pass criterion
======================  =======================================================
Records                 Every record equals the model's, bit for bit, in beat
                        count and TLAST position
Ordering                Every record matches the head of its book's queue
Completeness            Every queue is empty at the end and no record arrives
                        without an expected one
Output protocol         A stalled ``m_axis`` beat keeps TVALID, TDATA and TLAST
Reset outputs           ``s_axis_tready``, ``m_axis_tvalid``, ``pready``,
                        ``pslverr`` and ``irq`` are low while ``rst_n`` is low
Reset registers         Read from the first cycle after reset: ID and VERSION
                        values, every counter, STALE, ERR_STATUS, IRQ_ENABLE
                        and the epochs 0
Initialization          No beat is accepted before a STATUS read shows
                        INIT_DONE, nor within 8,192 cycles of reset release.
                        The beat offered since release is accepted within 2
                        cycles of the first INIT_DONE read
Latency                 An event that slides no anchor is counted in the
                        maximum latency, and in a test with the latency limit
                        each one over 10 cycles is printed and fails the test,
                        with the slides pending when it was accepted. An event
                        that slides an anchor has no bound
Registers at the end    Every register the model predicts (STALE, ERR_STATUS,
                        OVF_LEVEL, STASH_LEVEL, EPOCH_LO, EPOCH_HI, the event
                        counters, CNT_ERR and CNT_SLIDE) equals the model, and
                        the model's own audit finds no fault
Assertions              No bound checker fires
======================  =======================================================

Tests
=====

Each test runs on its own fixed seed. The tests are listed in the table below.
A paced test offers one beat every 2 cycles and requires ``s_axis_tready`` to
stay high while a beat is offered after the first acceptance. A test with the
latency limit requires every record within 10 cycles.

==================  ====  =========================================  ==============================
Test                Seed  Stimulus                                   Own criterion
==================  ====  =========================================  ==============================
uc1_mixed           1     1,000,000 events of the mixed flow across  Paced, latency limit, maximum
                          16 books                                   latency printed
drain               2     6,000 events of the drain flow, in which   Paced, latency limit
                          500 sparse levels on one side are built
                          and drained at one book's full rate
modify_stream       3     20,000 events of the modify stream, in     Paced, latency limit
                          which the best level's lone order is
                          moved below the ladder on every event
errors              4     100,000 events of the error flow, then a   Paced, latency limit. Every
                          reset and one directed case for each       error row that is built (1 to
                          built error row, then the register rules   9) is raised, ERR_WINDOW
                                                                     never
corners             5     The directed cases of section 3.1, then a  Paced, latency limit, intended
                          reset and 5,000 events of the crossed      end state reached
                          flow
backpressure        6     150,000 mixed events with random gaps and  Nothing lost or duplicated,
                          random ``m_axis_tready``                   latency printed only
burst               7     150,000 mixed events offered back to back  ``s_axis_tready`` falls at
                                                                     least once, latency limit
reset               8     Mixed flow, reset asserted mid-cycle with  Paced, all checks hold after
                          records in flight, then 20,000 events      the second reset
                          more from a new seed
fill                9     Fill flow until 32,768 live orders         Paced, 32,768 orders reached
                                                                     unless the model predicts
                                                                     ERR_STASH_FULL
recovery            10    300,000 events of the recovery flow, then  Paced, latency limit, at least
                          a readback of every book                   20 clears
stash_recovery      11    Recovery flow on books 0 to 13 with an     Paced, latency limit. Book 14
                          exhausted stash on book 14 and a gap on    raises ERR_STASH_FULL, both
                          book 15, each cleared and replayed under   books recover, readback
                          traffic, then a readback
many_clears         17    150,000 events with 40 clears and          Paced, latency limit
                          replays of book 1, then a readback
clear_wait          12    Sixteen clears of book 3 within one        Section 3.5
                          scrubber pass
clear_race          13    Clears right behind deletes, executes and  Paced, latency limit, no
                          modifies that start refills, 24 cases      stale book, readback
anchor_release      14    Sides emptied at full rate, then an add    Paced, latency limit, no
                          5,000 ticks away, 24 cases                 error in the model
reset_edges         15    Resets with the output stalled, during     Section 3.6
                          initialization and during a clear wait
snapshot            16    Walks of every book after mixed traffic    Section 3.7
                          and through the 500-level drain
sliding_cases       18    Sides whose window empties while overflow  Paced, latency limit, no
                          holds their levels, and clears right       stale book, readback
                          behind better-price slides, sliding on
ovf_recovery        19    100,000 events of the overflow fill flow,  Paced, latency limit,
                          sliding on, then a readback                ERR_OVF_FULL raised
uc3_limit_move      21    60,000 events of the jump flow, in which   Paced, latency limit, slide
                          the touch of one book moves 1,500 ticks    checks, at least 100 jumps
                          worse or better in one event while the     each way and 100 slides of 1
                          other books trade                          to 4 levels
uc3_walk            22    300,000 events of the guard-band walk      Paced, latency limit, slide
                          over all 16 books                          checks, at least 2,000 slides
                                                                     and 500 of 1 to 4 levels
ovf_fill            23    24,000 events of the one-book overflow     Paced, latency limit, slide
                          fill. Input stops at each ERR_OVF_FULL,    checks, at least 4 fills, by
                          and the registers are read with nothing    new levels and by a slide
                          in flight
slide_corners       24    The directed cases of section 3.2, then    Latency limit, slide checks,
                          every order deleted best first             intended end state
slide_drain         25    Review case S1: 81 levels at the touch     Latency limit, slide checks,
                          and 128 at the far end of the window, an   a slide of 128 levels
                          add 65 ticks better that spills the 128,
                          the best 34 levels deleted one per event
                          while it runs, then every order deleted
empty_ladder        26    Ladders drained at one book's full rate    Latency limit, slide checks,
                          above levels that lie below them, one      no stale book, section 3.9
                          event of the side in the gap, 16 cases
window_empty        27    Windows emptied while the overflow store   Latency limit, slide checks,
                          holds levels of their side, 12 cases       no stale book, section 3.9
modify_window       28    Orders moved from the ladder to beyond     Latency limit, slide checks,
                          the window and back, both sides, all 16    no stale book, section 3.9
                          books interleaved
deep_refill         29    Sides of 60 levels, the deeper half or     Latency limit, slide checks,
                          two thirds past the window, drained by     refill time, section 3.9
                          deletes and executes, 6 cases
slide_dr1           30    Review cases R1 and R2 on both sides, a    Latency limit, slide checks,
                          worse slide through the move engine, and   snapshots of both books
                          a side that loses its last level while it
                          slides
slide_dr5           31    Review case R5 on both sides: an add 600   Latency limit, slide checks,
                          ticks better that spills 4 levels, then    latency of every event
                          22 events of its book on ladder levels
held_many           32    A 120-level spill of book 15 while 12      Latency limit, slide checks,
                          other books add a best level 450 ticks     snapshots of all books,
                          better than their touch, then 400 events   OVF_LEVEL and CNT_SLIDE
slide_many_sides    33    16 sides sliding at once and 4 again,      Latency limit, slide checks,
                          second slides during and after the first,  snapshots after each phase
                          and a staggered phase
slide_flow_rate     34    100,000 events of a one-book band walk,    Paced, latency limit, slide
                          70 percent on the walking book             checks, refill time
clear_behind_defer  35    A slide whose event changes a level below  Slide checks, snapshots, no
                          the ladder in a moved word, with a clear   latency limit
                          of its book 2, 4 or 6 cycles behind, both
                          sides, 60 rounds
defer_errors        36    Deferred changes that wrap a quantity or   Stale flags, error registers,
                          find the overflow store full, followed by  snapshots, no latency limit
                          events of the book every 2 cycles
held_drop           37    A held ladder level pushed out of the      Slide checks, snapshots, no
                          ladder by better adds and changed again    latency limit
                          below it before its slide ends, 16 rounds
double_loss         38    A deferred change and a held write that    Error counters, sticky errors,
                          lose levels to a full overflow store,      snapshots, no latency limit
                          swept over 0 to 40 cycles of alignment
slide_refill        39    Deletes and executes at the full rate on   Refill time, CNT_SLIDE,
                          a sliding side with deep levels, and       OVF_LEVEL, snapshots
                          sides emptied during their own slide
defer_better        40    Levels created better than the window      Snapshots, OVF_LEVEL, no
                          right behind a slide's trigger             latency limit
stop_spill_restore  41    A 4-level spill and a 4-level restore,     Paced, stop checks, slide
                          levels in one leaf word and in four        budget, snapshots
                          words, each with 8 events of its book
                          behind it and other books in every other
                          slot
stop_many_books     42    Four books spill 4 levels in neighbouring  Paced, stop checks, slide
                          slots, then five books slide 4 levels      times printed only, snapshots
                          within 10 cycles
stop_walk           43    30,000 events of the jump flow, then       Paced, stop checks, slide
                          90,000 of the guard-band walk over 16      budget, latency per book
                          books                                      printed
stop_clear_gap      44    A clear 1 to 3 slots or 2 to 6 slots       Paced, stop checks, gap and
                          behind a spill, a gap 1 or 2 slots behind  stale state, snapshots
                          one, and stopped events that trigger a
                          second slide
stop_ovf_full       45    Spills into an overflow store with 2 free  Paced, stop checks, stale and
                          entries while other books trade, with the  error state, snapshots
                          book's clear 1 to 3 slots behind in later
                          rounds
stop_stash          46    A stash filled to one free entry, a clear  Paced, stop checks, no
                          of a sliding book, then adds of another    ERR_STASH_FULL, snapshots
                          book that need the freed entries
stop_port_share     47    A 4-level restore and a 4-level spill      Stop checks, slide budget,
                          while 14 books send price-changing         held-off cycles printed
                          modifies below the ladder in every slot
                          that the sliding book leaves
stop_snapshot       48    A walk under two-beat records of 14        Paced, stop checks, walks
                          books, and a walk of a book that spills 4  equal the model
                          levels during it
stop_fast           49    Slides that move nothing, better and       Paced, stop checks, no slide
                          worse, with the next event of the book 1   moves a level
                          or 2 slots behind
stop_sweep          50    Three full executes of the touch at one    Paced, stop checks, slide
                          book's full rate ending in a 4-level       budget, refill time
                          restore, 6 books
stop_empty_reset    51    Sides emptied right behind their slide,    Paced, stop checks, reset
                          then a reset 5 cycles after a spill's      checks, snapshots
                          trigger and an access in the first cycle
                          after it
stop_bank_modify    52    Price-changing modifies whose levels lie   Stop checks, refill time,
                          below the ladder in one bank at the full   held-off cycles printed
                          rate, with a ladder delete every 8 slots
out_room_replay     53    Stopping books whose events replay as      Walks equal the model at every
                          two-beat records, repeated walks and       SNAP_END, walk level count,
                          ``m_axis_tready`` high half of the time,   held-off cycles printed
                          then 30,000 events of the band walk
key_extremes        54    Levels at both ends of the 32-bit price    Latency limit, slide budget,
                          range on both sides, slides across it,     registers after every phase,
                          walks, random traffic near both ends       snapshots
refill_head_switch  55    Deletes of the best levels with refills    Registers, snapshots, at
                          searching the overflow store, a slide      least one anchor switch that
                          that moves nothing and an add at once,     cuts a refill chain beside a
                          300 slides that move nothing over refill   head, switch count and
                          chains running past the ladder, then       held-off cycles printed
                          250,000 cycles of random traffic
ingress_held_start  56    One-bank price-changing modifies and       Latency limit, no slide,
                          ladder deletes, beats in bursts with       held-off cycles and refill
                          random gaps                                time printed
switch_drain        64    Sides drained at one book's full rate      Latency limit, slide checks,
                          after their touch goes and the anchor      section 3.9, the model leaves
                          switches with nothing to move, 3,200       levels only past the window
                          cases                                      as often as intended
==================  ====  =========================================  ==============================

Tests 35 to 40 were written for the held writes and deferred changes of an
earlier slide path, which no longer exist. They keep their stimulus, events
of a book meeting its own slide, and check the latency limit for events that
are not stopped. Every test turns the input stall check off. Tests 41 to 52 use
the stop checks of section 3.10 in place of the latency limit.

Every test also measures the refill time of section 3.8.

Tests 57 to 63 check stale drops, error counting, high-water reads and the
release of held-back books. They are listed in the table below. Registers are compared with the model when the block is quiet, except where
a test reads them at stated cycles. Tests 57 to 59 clear ERR_STATUS and the
counters after each round, in the block and in the model, so each round's
registers are checked on their own and a ``ROUND`` line gives its result.

=====================  ====  ======================================  ==============================
Test                   Seed  Stimulus                                Own criterion
=====================  ====  ======================================  ==============================
stale_behind_error     57    An undefined type or a sequence gap 0   Latency limit, paced where
                             to 4 idle cycles behind ERR_DUP_ADD,    the gap is at least 1 cycle,
                             ERR_UNKNOWN, ERR_ZERO_QTY,              follower dropped as stale
                             ERR_OVER_EXEC and ERR_QTY_OVF           with no error
modify_wrap_next       58    A modify whose level wraps, or whose    Latency limit, add behind it
                             new level finds the overflow store      dropped as stale
                             full, then an add 0 to 3 idle cycles
                             behind it
slide_loss_clear       59    A slide that moves 4 levels into 2      Paced, ERR_OVF_FULL counted
                             free entries, then a clear, nothing or  once for the slide, stale
                             an add of the book                      drop with no second count
stash_high_water       60    The first two stash entries, and two    STASH_LEVEL high water never
                             new overflow levels, taken by adds of   below its live count, values
                             two books 4 cycles apart                within the model's bounds
                                                                     when read 2 to 10 cycles
                                                                     after the last acceptance
undefined_side_refill  61    90 deletes of the best ask, each        Paced, latency limit, refill
                             followed by type 6 with the side bit    time
                             set, at the full rate of one book
bank_modify_rounds     62    60 rounds of modifies of every book to  Paced, latency limit, refill
                             a new deepest level, levels 3 and then  time after price-changing
                             2 ticks apart, then every book drained  modifies, no slide in the
                                                                     2-tick phase
hold_release_order     63    Book 0 made to run its ladder dry with  Latency limit for book 2,
                             deletes at the full rate, first with    held-off cycles printed
                             undefined types between them, then
                             with its deeper bids in the overflow
                             store, then from 200 window levels,
                             and adds of book 2 in between
deep_modify_next       65    Modifies whose two levels lie past the  Paced, latency limit, every
                             window, each followed 0 to 3 slots      beat 2 cycles apart, levels
                             behind by an event of every kind of     past the window and the
                             its book, with a wrap, a full store,    ladder, follower dropped as
                             or a lone level moved in a full store,  stale after an error only
                             and adds of books 4 to 7 in every
                             other start slot
reg_after_record       66    One event of book 1 at a time: adds     Every field between the
                             past the window, a modify, execute,     model's values before and
                             delete, undefined type, duplicate add   after the event, equal to the
                             and clear, each with one read of        value after once beat 0 has
                             OVF_LEVEL, a counter or ERR_STATUS 3    been valid, reads in the
                             to 16 cycles after acceptance, in both  cycle after beat 0
                             start slot phases
counter_edges          67    Single beats and walks of an empty      CNT_EVENTS counts a beat from
                             book, with reads and COUNTER_CLEAR      the cycle after acceptance,
                             swept around each acceptance and each   CNT_SNAPSHOT counts a walk
                             walk's end                              exactly when BUSY reads 0,
                                                                     clears meet both as the
                                                                     Registers section states
=====================  ====  ======================================  ==============================

The slide checks of the tests above are listed in the table below.

======================  =======================================================
Check                   Pass criterion
======================  =======================================================
Slide matching          Every model slide has one pulse of its book side, in
                        order, and no pulse comes without one
Slide budget            A slide that moves at most 4 levels pulses within 24
                        cycles of the accept of its event
Slide report            Slide count, mean and maximum latency per book side,
                        and the maximum latency over non-sliding events, are
                        printed
Overflow registers      OVF_LEVEL and CNT_SLIDE equal the model at the end
======================  =======================================================

The directed slide tests offer one beat every 2 cycles but are not paced,
because their traffic is one book at a time and the specification lets a
book that moves levels hold its beats and, once the hold buffer is full, the
input. Their held-off cycles are printed in the result line.

At each stop of ``ovf_fill`` the filling book must be the only stale book in
the model and in STALE, ERR_OVF_FULL must be set, the model's high water must
be 256, and every register must equal the model.

Directed Corner Cases
---------------------

The directed cases of the ``corners`` test are given in the table below. They
run one event every 2 cycles, so each pair of neighbouring events of a book
meets in the pipeline. At the end of them the model must show no stale book,
only ERR_UNKNOWN in ERR_STATUS and a stash high water of at least 6, or the
cases did not do what they were written for.

=====  =====  =================================================================
Case   Book   Events
=====  =====  =================================================================
C1     0      An execute empties the best level and an add at that price
              follows directly, on both sides and after a partial execute
C2     1      Add, modify at the same and at a new price, execute, re-add,
              delete and a change of side, all on one order ID
C3     2      Six IDs with equal ``h0``, then 14 IDs with equal ``h0`` and
              ``h1`` that fill both candidate sets and reach the stash, then
              deletes, modifies and re-adds on those sets
C4     3      A bid at and above the best ask, then uncrossing
C5     4      40 ask levels and 40 bid levels, then the best order of each
              side moved below the ladder and a deep order moved to the touch
C6     5      Clears followed at once by events of the book, including two
              clears in a row and an event on an order the clear removed
C7     all    Six rounds of adds and six of deletes and executes over all 16
              books in turn
=====  =====  =================================================================

IDs that share a set are found from the order-table hash of the
specification, which the testbench restates. Both hashes are linear in the
order ID, so every ID that differs from a base ID by a vector of their common
null space lands on the same pair of sets. The model's own hash of every such
ID is compared with the restated one.

The directed part of the ``errors`` test raises ERR_SEQ_GAP, ERR_TYPE (types 0,
6 and 7), ERR_DUP_ADD, ERR_UNKNOWN, ERR_ZERO_QTY (add and execute),
ERR_OVER_EXEC, ERR_STASH_FULL (25 orders on one pair of sets) and
ERR_QTY_OVF on separate books, and ERR_OVF_FULL by a directed fill of the
overflow store. The former window cases (ask, bid and modify far from the
touch) now slide the anchor and raise nothing. It then clears
books 0 to 10 and adds an order to each. Book 11 stays stale. Books 12 to 15
then take an error raised in each unit (ERR_UNKNOWN, ERR_OVER_EXEC and
ERR_DUP_ADD, and a far add that now slides instead) followed in the very next
slot by the book's next
event or by its clear, so the event right behind an error must be dropped and
a stale request that reaches ingress after the clear must be ignored.

Directed Slide Cases
--------------------

The directed cases of the ``slide_corners`` test are given in the table
below. Each runs on its own book, one event every 2 cycles, and every book is
then emptied by deletes of its best order, so every level, including the ones
restored from overflow, shows as the touch in a record. At the end the model
must show no error and no stale book, every case book from 1 to 11 must have
slid at least twice, and the overflow high water must be at least 4. *A* is
the anchor before the case's first slide.

=====  =====  =================================================================
Case   Book   Events
=====  =====  =================================================================
D1     0      Ladder orders of both sides, the best among them, moved 4,500 to
              200,000 ticks beyond the window and back into the ladder
D2     1      A worse slide that restores 3 levels, and a clear in the very
              next slot
D3     2      A worse slide, a better slide that spills the 3 levels back, a
              delete of one of them, and a clear
D4     3      A worse slide, two more events of the book, then a clear
D5     4      Both sides slide in neighbouring events, each moving 2 levels:
              the ask touch 240 ticks worse and the bid touch 210 better, then
              back, then again
R1     5      Touch at *A* + 300, next level at *A* + 700 and two levels
              beyond the window. The touch is deleted and two adds at the old
              touch follow at once. Then two adds at one new best price 600
              ticks better, during a slide that spills 2 levels
R2     6      Touch at *A* + 300, next level at *A* + 700, levels at
              *A* + 4,148 and *A* + 4,396. Deleting the touch slides to
              *A* + 320 and restores both into the words the slide reuses
S2     7      Touch at *A* + 400, next at *A* + 1,500, a level at *A* + 4,496.
              Deleting the touch restores it into the slot of *A* + 400,
              where an order is added and deleted at once
L1     8      Bids next to 2^31 - 1, with an anchor below -2^31 in keys
L2     9      Asks next to 2^31 - 1, with a window end above 2^31
L3     10     Bids next to -2^31, with keys up to 2^31
L4     11     Asks next to -2^31, with an anchor below -2^31
=====  =====  =================================================================

Cases L1 to L4 move the touch 1,500 ticks worse and back three times, and
L1 and L4 restore and spill 3 levels each time.

Register Rules
--------------

At the end of the ``errors`` test the register rules in the table below are
checked.

======================  =======================================================
Access                  Expected result
======================  =======================================================
Read of 0x0FC or 0x00E  ``pslverr`` high and data 0
Write to ID             No error, ID unchanged
IRQ_ENABLE with strobe  Only the written bytes change
IRQ_STATUS              ERR_STATUS and IRQ_ENABLE, bit 16 for any stale book
``irq``                 High while IRQ_STATUS is not 0, within 4 cycles
ERR_STATUS W1C          Written bits clear, only in bytes with their strobe
COUNTER_CLEAR           Every counter reads 0, and none changes while byte 0
                        has no strobe
======================  =======================================================

Recovery Cases
--------------

The readback that ends the recovery tests deletes every live order of every
book, books interleaved, one event every 2 cycles. Each delete's record names
the level it changes, so every level of every book is compared with the model
without a snapshot. The testbench keeps its own copy of the live orders from
the records the model accepts.

In ``stash_recovery`` the generator is held to books 0 to 13 and the directed
events of books 14 and 15 are released into its stream at fixed event counts.
Book 14 adds 25 orders on one pair of sets, which fill both sets and the
stash, and book 15 skips two sequence numbers. Both books are cleared and
replayed while the other books keep their own recovery flow. Any other book
that the shared stash makes stale is checked against the model like the rest.

The ``clear_race`` cases build 40 lone-order levels on one side of a book, so
the ladder and its reserve are full and levels lie below them. A delete, an
execute, a modify to below the ladder, or three deletes then start refills,
and the clear follows after 0, 1 or 2 events of the other side. New orders on
the cleared book must show only themselves. The ``anchor_release`` cases build
36 levels and delete them one per slot, best first, the two deepest first,
or best first after 30 modifies that move the best order below the rest. An
add 5,000 ticks away from the old touch follows after 0 to 3 events of the
other side. The model has released the anchor, so the add must be accepted.
The test prints how many cycles a ladder stood empty above remaining levels,
which is the condition these cases aim at.

Clear Wait
----------

The ``clear_wait`` test adds six orders to book 3 at epoch 0 and clears the
book 15 times with orders of every epoch, all within the first scrubber pass.
Its 16th clear must wait. The criteria are given in the table below.

=====================================  ==========================================
Check                                  Pass criterion
=====================================  ==========================================
Wait                                   ``s_axis_tready`` low for at least 1,000
                                       cycles in a row with a beat offered, and
                                       at most one beat accepted behind the clear
Status                                 STATUS.CLEAR_WAIT reads 1 during the wait
                                       and 0 after it, SCRUB_STATUS advances
Length                                 At most two passes (32,774 cycles)
No stale order                         The epoch-0 IDs are added, modified and
                                       deleted again as the model expects
State                                  Records exact, then a readback
=====================================  ==========================================

Latency and the stall check are off from the waiting clear to the end of its
wait, because the clear holds the input by design.

Reset Cases
-----------

The ``reset_edges`` test runs the resets in the table below. After each
release an APB write to IRQ_ENABLE starts in the first cycle, is read back,
and is followed by a read of every mapped register, all while the order table
initializes. Every register must read its reset value, and STATUS must read 0.
The common initialization checks then apply, and traffic from a new seed must
match the model.

=====================================  ==========================================
Reset                                  Condition
=====================================  ==========================================
Mid-traffic                            Output stalled for 400 cycles so input is
                                       held off, an APB write to IRQ_ENABLE in
                                       its access phase, a beat offered during
                                       the whole reset
During initialization                  3,000 cycles after release, INIT_DONE 0
During a clear wait                    Book 3 at its 16th clear with
                                       CLEAR_WAIT read as 1
=====================================  ==========================================

Snapshots
---------

The ``snapshot`` test feeds every output record, event and snapshot records
alike, to the model's consumer book from reset. After 20,000 mixed events it
walks every book through SNAP_CTRL and checks, for each, that SNAP_STATUS
shows the walk busy, that SNAP_END arrives, that its level counts equal the
model's, and that the consumer book equals the model. Four walks then run
under live traffic, and every book is walked again once the traffic stops.
A start while busy must set ERR_SNAP_BUSY, count once in CNT_ERR[11] and send
no second walk. CNT_SNAPSHOT must count the walks. The drain flow is then
walked after every 250 events, and at least one walk must see 450 levels or
more on the drained side.

Refill Time
-----------

Every test measures how quickly a ladder shows its levels again. The monitor
matches each event and clear pass of the ladder (``ladder_sched_result_s4``)
to the event's model level counts, in book order, and reads the status of
every book side (``ladder_sched_status``) in every cycle. After an applied
event, a side whose visible levels, min(count, 32), fall short of min(32,
the model's level count) is in deficit until they are reached again, counted
in cycles from the event's pass. A later event of that side lowers the goal
when it removes levels. The maximum is printed separately for deletes and
executes, for price-changing modifies and for other events. A delete or
execute that takes more than 8 cycles fails the test.

The monitor also fails a test when a side holds more levels than the model,
when a side that reports holding every level holds a different number, or
when a pass cannot be matched to an event. Books are left out from the event
that makes them stale until their next clear. The checker
``sdw_ladder_status_sva`` adds, from the ladder ports alone, that only a pass
of a book side or a clear of its book changes its status, that an event pass
moves the count by at most two, an append by zero to two, and that a clear
leaves zero.

Window and Overflow Cases
-------------------------

The tests ``empty_ladder``, ``window_empty``, ``modify_window``,
``deep_refill`` and ``switch_drain`` are directed and run in phases. Each
phase offers its events one every 2 cycles, waits until every record has
been compared, and then compares every register the model predicts,
OVF_LEVEL and CNT_SLIDE among them. The last phase deletes every order,
best first on each side, so every level shows as the touch in a record.
Every case side sets its anchor *A* with its first level at *A* + 340. Each
test ends with the model showing no stale book and no error, or its cases
did not do what they were written for, and prints how many records differed
from the model, how many were late and for how many cycles a ladder stood
empty above remaining levels.

The cases are given in the table below. Keys are offsets from *A*, and a key
above *A* + 4,095 lies beyond the window.

==============  ===============================================================
Test            Cases
==============  ===============================================================
empty_ladder    36 lone-order levels from *A* + 340 and three levels below
                them, at 480 to 500 (in the guard band), 2,000 to 2,500, 4,600
                to 5,200 (overflow), or 2,000, 4,600 and 5,200. The 36 are
                deleted best first, then after 0 to 2 events of the other side
                comes an add at 341, an add below the remaining levels, a
                delete, a partial execute or a modify of the best remaining
                level, followed by adds at 340 and just below the remaining
                levels. The books are built together and drained one at a time
window_empty    Six levels from 340 and deep levels at 4,096 upward, or spread
                over 4,100 to 20,070, or at 8,000 to 12,000. The six are
                removed by deletes, by a full execute, or by a modify of the
                last to 4,300, so the window empties and the side slides to its
                first overflow level. One case adds at 340 right behind that
                event, one empties both sides of its book in neighbouring
                events. Where deep levels are left, the window is emptied again
modify_window   40 levels from 340 and levels at 1,500, 1,501 and 7,000 on each
                side. Orders at the touch, at level 10 and at level 33 move to
                5,000, 6,000, 4,096, 4,095 and 20,000 and back. One order moves
                to 200, which slides the anchor, and then to 4,500. Others move
                between overflow keys, between window keys below the ladder,
                and from overflow into the ladder. Bid and ask events alternate
                and all 16 books are interleaved
deep_refill     30 window levels 3 keys apart and 30 levels from 4,100 on, or
                20 window levels and 40 levels 500 keys apart from 4,200 on.
                Every level is removed best first by a delete or a full
                execute, with a partial execute before every third in one
                variant. Books 0 to 3 are drained one at a time, books 4 and 5
                together, and the six cases hold 200 overflow levels
switch_drain    A touch at 340, 31 levels from 600 spaced 40 apart, 2 to 6
                levels from 3,000 spaced 4 apart, 1 to 5 levels spaced 100
                apart from 6,000 or, in the far cases, from 7,000, and in half
                of the cases 8 levels from 12,000. Each delete of 0 to 3
                levels from 1,000 waits for a quiet block, then the touch
                goes, which slides the anchor to 256 with nothing to move. The
                side is drained best first one book at a time, one delete
                every 2 to 5 cycles. The slide at the jump to 3,000 restores
                the levels from 6,000, whereas the far cases keep them past
                the window until the last window level goes. Every
                combination makes 3,200 cases in 200 rounds of 16 books, and
                each round ends with every order deleted
==============  ===============================================================

Stopped Books
-------------

The ``stop_`` tests drive a slide that moves levels while other books send
one beat every 2 cycles, and they tell the records of a stopped book apart.
An event is stopped when it is accepted while the model has a slide of its
book that moves levels and whose pulse has not yet come, or while an earlier
stopped event of its book has no record yet. Slides and pulses are matched
per book side by the test's own monitor. The stop checks are given in the
table below.

======================  =======================================================
Check                   Pass criterion
======================  =======================================================
Records not stopped     Every record of an event that is not stopped and slides
                        no anchor leaves within 10 cycles of its accept
Stopped records         Counted and their maximum latency printed, no bound
Slide budget            A slide of 1 to 4 levels whose trigger was not stopped
                        pulses within 24 cycles of the trigger's accept, except
                        in ``stop_many_books``, which prints the times only
Slide matching          Every model slide has one pulse of its book side, in
                        order, and no pulse comes without one
Input                   In a paced test ``s_axis_tready`` stays high while a
                        beat is offered. Other tests print the held-off cycles
Phase end               Every register the model predicts, after every phase
Intent                  The model made the slides each test was written for
======================  =======================================================

Every slide's time, levels moved and whether its trigger was stopped are
printed, except in ``stop_walk``, which prints per-book maxima. Each case side
sets its anchor *A* with its first level at *A* + 340. A spill side holds 12
ladder levels behind its touch and 4 levels at 3,460 to 3,500 (one leaf word)
or at 3,460, 3,530, 3,600 and 3,670 (four words), and an add at *A* - 260
slides it to *A* - 640, whose window ends at 3,455. A restore side holds a
lone touch at 340, ladder levels from 700 and 4 overflow levels at 4,100 to
4,150 or 4,100 to 4,310, and deleting the touch slides it to *A* + 320. The
cases are given in the table below.

==================  ===========================================================
Test                Cases
==================  ===========================================================
stop_spill_restore  Books 0 and 1 spill from one and four words, books 2 and 3
                    restore into one and four words. Each trigger is followed
                    by 8 events of its book, one every 4 cycles
stop_many_books     Books 0 to 3 trigger spills in four neighbouring slots.
                    Books 4 to 8 then trigger three spills and two restores in
                    five neighbouring slots, so the fifth finds every engine
                    context busy. Three events of each book follow
stop_walk           The jump and guard-band walk flows of ``uc3_limit_move``
                    and ``uc3_walk``, shorter, with the stop checks
stop_clear_gap      Books 0 to 5 clear 1, 2 or 3 slots behind their trigger,
                    back to back or with other books between, and are built
                    again. Books 6 and 7 skip two sequence numbers 1 or 2 slots
                    behind it, and must then be the only stale book. Book 8
                    adds a better touch at -3,300 one slot behind, which spills
                    2 more levels. Book 9 deletes its bid touch one slot behind
                    an ask spill, which restores 4 bid levels
stop_ovf_full       Book 15 holds 254 overflow levels. Book 0 spills while book
                    15 resizes its overflow levels and other books trade, and
                    must be the only stale book, with ERR_OVF_FULL raised.
                    Books 1 to 3 spill into the same store with their clear 1,
                    2 or 3 slots behind, and no book may be stale afterwards
stop_stash          Book 0 holds 23 orders on one pair of sets, book 1 holds 8
                    on its own pair. Book 0 spills, its clear follows one slot
                    behind, and book 1 adds 3 orders on its pair right after.
                    No ERR_STASH_FULL may be raised
stop_port_share     Books 2 to 15 hold 34 ladder levels and 16 lone orders from
                    600, each moved by 1 key and back by modifies
stop_snapshot       Book 0 holds 51 levels per side and is walked under 300
                    two-beat events of other books. Book 1 is walked while it
                    spills, and the walk must overlap the spill. After each
                    walk the consumer book must equal the model
stop_fast           Better slides with no level in the leaving words, followed
                    by adds at -250, 3,500 or 345, and worse slides with
                    nothing to restore, followed by adds at 650, 4,200 or 705
stop_sweep          Touch levels at 340 to 342 fully executed, then four
                    executes at 700 to 703. Books 0 to 3 hold 40 levels from
                    700, so their refills stay on keys that both anchors keep.
                    Books 4 and 5 hold 29, so level 32 must come from the
                    restored levels, and their deficit is printed only
stop_empty_reset    Book 0 spills and book 1 restores, each followed by deletes
                    of every order of the sliding side, then new levels. Book 2
                    spills, the block is reset with books 3 to 15 trading, and
                    after the first-cycle access and initialization the same
                    build and spill run again
stop_bank_modify    Books 0 to 7 hold 44 levels on even keys from 340 and 16
                    lone orders on even keys from 600, all in bank 0.
                    Seven of every eight slots move one of those orders by 2
                    keys, the eighth deletes a ladder level
==================  ===========================================================

Which book receives the last overflow entry when several need one depends on
timing, so ``stop_ovf_full`` takes every new entry from the spilling book and
the other books only resize levels they already hold. The level-32 deficit of
``stop_sweep`` and ``stop_bank_modify`` is checked against 8 cycles after
deletes and executes, as in every test, except for books 4 and 5 of
``stop_sweep``, and printed after price-changing modifies.

Limit Cases
-----------

Tests 53 to 56 drive cases at the limits of the output queue, the key range,
the refill contexts and the start slots. Every record is compared with the
model and every register the model predicts is read after each phase. Tests
53 and 55 have output backpressure or guard-band walks on many books, so
their latency, input stalls, slide times and refill times are printed only.
The cases are given in the table below.

==================  ===========================================================
Test                Cases
==================  ===========================================================
out_room_replay     Book 0 holds 40 levels per side, takes no events and is
                    walked again and again, each walk checked at its SNAP_END
                    against the model and against the SNAP_LEVEL records
                    received. Books 1 to 6 alternate a 4-level spill and
                    restore, two books per round with the second trigger 1 to
                    4 beats behind the first, each followed by five size
                    changes behind the touch. Books 7 to 15 send two-beat
                    records. ``m_axis_tready`` is high in 50% of the cycles,
                    35% or 65% in some rounds. The band walk follows with one
                    book walked under its own traffic
key_extremes        Book 1 from reset, one event every 2 cycles: asks at
                    2147483647 and -2147483648, then the second deleted. The
                    model must give anchors 2147483264 and -2147483968, one
                    overflow level and two slides. Book 2 does the same with
                    bids, whose keys reach 2^31. Book 3 holds four levels near
                    each end on both sides, slides across the range and back,
                    and moves an order of each side to the other end. Book 5
                    takes 3,000 random events within 120 ticks of both ends
refill_head_switch  One side of every book holds its touch at 340, levels at
                    500, 505 and 508, 30 levels from 600, 0 to 3 levels from
                    3,000 and 8 from 6,000 in the overflow store. The four best
                    are deleted, the fourth sliding the anchor to 256 with
                    nothing to move, and an add at 590, 300, 4,300, 700 or
                    6,050 follows at once, back to back in one pass and with
                    random input gaps and 0 to 3 other beats between the
                    deletes in the next. Six timed rounds then send the first
                    three deletes of one book back to back, wait 0 to 5 idle
                    cycles, and send the fourth delete and the add back to
                    back. A sweep then builds one side of one book at a time,
                    the books in turn and both sides: the touch at 340, 31
                    levels 40 ticks apart from 600, 5 to 10 levels 4 ticks
                    apart from 3,000 and 2 to 6 overflow levels 100 ticks apart
                    from 6,000, one order each. After the input drains, 0 to 4
                    ladder levels from 1,000 are deleted one at a time, each
                    followed by a drain, and the touch delete then slides the
                    anchor to 256 with nothing to move. A switch counts when a
                    refill context of its side that neither waits on the
                    overflow store nor ends on an overflow level has a live
                    predecessor of either kind, and another context of the side
                    of neither kind is a head. The test fails when no switch of
                    the sweep counts. The random part trades near the touches
                    of books 0 to 11 while books 12 to 15 move their mid 40
                    ticks at a time and cancel the levels it passes, with 36
                    levels 4 ticks apart and six levels 3,600 to 5,200 ticks
                    out per side. Each step of a walking book goes out as one
                    run of beats
ingress_held_start  Books 0 to 7 as in ``stop_bank_modify``, with a ladder
                    delete every 16 slots. Books 8 to 15 hold 50 levels on odd
                    keys and lose their best level every 8 slots. Five rounds
                    of 480 events have random input gaps and the sixth is back
                    to back
==================  ===========================================================

Running
=======

The tests are built once into ``build/tb`` and run in parallel with::

   dv/tb/run.sh

The script prints one line per test and ends with ``top: N passed, N
failed``. A test passes only when its simulation exits cleanly and prints a
passing result line. A build failure, a crash, a time-out or a missing result
line is a failure. ``TESTS`` selects tests, and ``EXTRA_ARGS`` passes
plusargs to every run: ``+events=N`` changes the event count and
``+trace_io=N`` prints every port beat up to cycle *N*.

The result line counts failed checks in two classes. ``figures`` counts
figure misses, which are a late record of a book not stopped, a slide over
its budget, a late level-32 refill and a cycle with a beat held off where
the test allows none. ``checks`` counts every other failed check, record
mismatches (``mismatches``) among them, and ``failures`` is the sum of the
two.

A failing test that is listed in ``dv/tb/known_failures`` is reported as
``KNOWN`` and does not fail the run, but only when it fails in the class
that its row names. The classes are given in the table below.

==================  ============================================================
Class               Failure accepted
==================  ============================================================
``figures``         Figure misses only, with ``checks=0``
``mismatches=N``    Exactly *N* record mismatches, with ``checks=N`` and
                    ``figures=0``
==================  ============================================================

A listed test must also print its result line and stop on the testbench's
own ``$fatal`` (exit code 1), with no checker message before it. A listed
test that fails in any other way, or that times out, is reported as
``FAIL`` with the reason. A listed test that passes is reported as ``PASS``,
and its row should then be removed.

A failing record is printed with the seed, the event index, the book, the
input event and the expected and actual beats in hex and decoded. The line
of a figure miss is marked ``figure:``. Each class prints its first 8
failures, and ``+report_limit=N`` changes that number.

Not Covered
===========

The cases below are not checked by these tests.

* Which level a slide holds where is seen only through records, OVF_LEVEL,
  CNT_SLIDE and the slide pulses. The spec's exception for a record that
  waits for a refill while a sliding side's ladder is empty is not told
  apart from other late records.
* CNT_REFILL depends on the implementation and is not compared. IRQ_ENABLE
  and IRQ_STATUS are checked only by the register rules of section 3.3.
* Level contents below the ladder are seen only through records and the
  readback of the recovery tests, because there is no snapshot to read them.

Planned Tests
=============

The test below is not written yet. Its rules are in the specification's
Anchor Sliding and Snapshot Walk sections.

* A snapshot after case S2 of section 3.2, once the snapshot walk is built.
