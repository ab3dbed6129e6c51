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
Registers at the end    Every register the model predicts (STALE, ERR_STATUS,
                        STASH_LEVEL, EPOCH_LO, EPOCH_HI, the event counters and
                        CNT_ERR) equals the model, and the model's own audit
                        finds no fault
Assertions              No bound checker fires
======================  =======================================================

Tests
=====

Each test runs on its own fixed seed. The tests are listed in the table below.
A paced test offers one beat every 2 cycles and requires ``s_axis_tready`` to
stay high while a beat is offered after the first acceptance. A test with the
latency limit requires every record within 10 cycles.

===============  ====  =========================================  ==============================
Test             Seed  Stimulus                                   Own criterion
===============  ====  =========================================  ==============================
uc1_mixed        1     1,000,000 events of the mixed flow across  Paced, latency limit, maximum
                       16 books                                   latency printed
drain            2     6,000 events of the drain flow, in which   Paced, latency limit
                       500 sparse levels on one side are built
                       and drained at one book's full rate
modify_stream    3     20,000 events of the modify stream, in     Paced, latency limit
                       which the best level's lone order is
                       moved below the ladder on every event
errors           4     100,000 events of the error flow, then a   Paced, latency limit. Every
                       reset and one directed case for each       error row that is built (1 to
                       built error row, then the register rules   7, 9 and 10) is raised
corners          5     The directed cases of section 3.1, then a  Paced, latency limit, intended
                       reset and 5,000 events of the crossed      end state reached
                       flow
backpressure     6     150,000 mixed events with random gaps and  Nothing lost or duplicated,
                       random ``m_axis_tready``                   latency printed only
burst            7     150,000 mixed events offered back to back  ``s_axis_tready`` falls at
                                                                  least once, latency limit
reset            8     Mixed flow, reset asserted mid-cycle with  Paced, all checks hold after
                       records in flight, then 20,000 events      the second reset
                       more from a new seed
fill             9     Fill flow until 32,768 live orders         Paced, 32,768 orders reached
                                                                  unless the model predicts
                                                                  ERR_STASH_FULL
===============  ====  =========================================  ==============================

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
ERR_OVER_EXEC, ERR_STASH_FULL (25 orders on one pair of sets), ERR_QTY_OVF
and ERR_WINDOW (ask, bid and modify) on separate books. It then clears
books 0 to 10 and adds an order to each. Book 11 stays stale. Books 12 to 15
then take an error raised in each unit (ERR_UNKNOWN, ERR_OVER_EXEC,
ERR_WINDOW and ERR_DUP_ADD) followed in the very next slot by the book's next
event or by its clear, so the event right behind an error must be dropped and
a stale request that reaches ingress after the clear must be ignored.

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

A failing record is printed with the seed, the event index, the book, the
input event and the expected and actual beats in hex and decoded.

Not Covered
===========

The cases below are not checked by these tests.

* Snapshots, anchor sliding and the overflow store are not built, so
  ERR_OVF_FULL, ERR_SNAP_BUSY and the limit move of 1,500 ticks are not
  tested. The epoch scrubber and a seventeenth clear are tested by the
  ``ordtab`` and ``ingress`` unit tests, not at the top level.
* CNT_REFILL depends on the implementation and is not compared. IRQ_ENABLE
  and IRQ_STATUS are checked only by the register rules of section 3.3.
* Level contents below the ladder are seen only through records, because
  there is no snapshot to read them.

Planned Tests
=============

The tests below wait for anchor sliding. Their rules are in the
specification's Anchor Sliding section.

* Ladder drain during a long slide: one side holds single-order levels at
  every key from *A* + 256 to *A* + 2,047, an add at *A* + 255 starts a slide
  that spills 128 levels, and deletes empty the best 34 levels one per event
  while it runs. Every record must show the true best price.
* Short-lived level during a slide: levels at keys 400 and 1,500 and an
  overflow level at 2,448 with *A* = 0. Deleting 400 slides the anchor to
  1,152 and restores 2,448 into slot 400, while an order is added and deleted
  at key 400. A snapshot afterwards must still hold level 2,448.
* The use-case tests of the requirements for the market moving: the limit
  move of 1,500 ticks, the guard-band random walk with per-book slide
  latency, and the overflow fill with ERR_OVF_FULL on one book only.
