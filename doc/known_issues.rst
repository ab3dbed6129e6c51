============
Known Issues
============

.. sectnum::

Open Items
==========

The table below lists every feature not yet built, every target not yet met
or not yet measured, every test that fails, and every weakness found by
reasoning or by a probe. Each line gives the reason.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 6 44 50

   * - ID
     - Item
     - Reason and status
   * - K1
     - A slide that has levels to move stops every book, and events accepted
       meanwhile lose the 10-cycle bound.
     - Until ingress holds the beats of one book, the move engine stops every
       event start through the ingress room signal and runs once no event is
       in flight. The per-book block is an output of the scheduler but is not
       connected. A slide with nothing to move keeps the bound. The move
       engine handles one level in about 4 cycles after a wait of about 12
       cycles, so a slide of 4 levels ends about 30 cycles after its trigger
       against the requirements' 24.
   * - K2
     - Refills do not search the overflow store.
     - A refill that finds the window exhausted while the side still has
       overflow levels keeps the horizon and searches again. A ladder that
       empties while its side has levels only in the overflow store shows the
       side empty, and no slide starts because the ladder has no top. The
       ladder then no longer equals the best levels of both stores. No test
       run here reached this state.
   * - K3
     - The snapshot walk has not been run at the top level.
     - The walk is connected to the scheduler and the register block and
       passes its ``snap`` unit test. The top-level tests ``corners`` and
       ``backpressure`` pass with it in place, but they start no walk, and the
       top-level snapshot test has not been run on this design.
   * - K4
     - ``make synth`` of the full design has not completed, so no timing
       figure for the whole block exists.
     - Synthesis of the ladder alone spent 3,271 s in abc, and a flat run of
       the whole block needs over 10 GB. Units were synthesized one at a time
       with the same configuration through the flow's ``synth-report``
       target, as ``syn/README.rst`` describes. Worst setup slack at the slow
       corner: ladder +130 ps, egress +479 ps, regs +181 ps, ordtab +478 ps
       and ingress +19 ps once nets driving the RAM macros were buffered. The
       deep store misses by 1,531 ps in the find-next stage from the leaf read
       to the key registers, where a serial first-bit scan followed the read
       mux. That scan has since been replaced by a log-depth prefix count and
       the two-word merge moved to the next stage, which has not been
       synthesized again. The scheduler was
       not synthesized because the run ran out of memory. Because the macros
       are black boxes, nets driving macro pins are not buffered by
       synthesis, so raw synthesis slack reads far worse than these figures.
   * - K5
     - Coverage and formal proofs are not built, and ``make mutants`` is not
       run by ``.ci/run``.
     - The invariants of the requirements are asserted in simulation only.
       All 30 mutants in ``dv/mutants`` have been run: 27 were killed and 3
       survived. M12 (refill tail default) and M26 (find-next first-word
       default) are believed equivalent by the reasoning in the mutant
       table, which is not yet proved with eqy. M19 (find-next read gate)
       is open and needs directed level-pipeline cases or a proof. Because
       ``make mutants`` fails on these survivors, CI does not run it yet.
       M01 is killed only by the top-level ``errors`` test, and the ingress
       unit test needs per-event checks of the drop, stale and error fields.
   * - K6
     - ``s_axis_tready`` is low in the odd cycle after a beat accepted in an
       even cycle.
     - No beat offered at one per 2 cycles is ever held off, whatever its
       phase, and the top-level tests count zero held-off beats. Keeping the
       signal high in that cycle would let a burst beat start 3 cycles after
       acceptance and break the 10-cycle bound.
   * - K7
     - Reserve refill time.
     - In the ``levelpipe`` unit test the reserve was refilled within 8 cycles
       after 465 of 466 deletes of the drain, the first taking 10 cycles.
       Under one price-changing modify every 2 cycles, 493 of 498 reserve
       refills took more than 8 cycles (at most 20), because each modify takes
       the spare store read. The ladder stayed at 24 levels or more and every
       record was exact. Level 32 itself is always refilled
       at once from the reserve in these runs.
   * - K8
     - OVF_LEVEL and CNT_SLIDE read 0, and the snapshot walk's scheduler
       ports are tied off.
     - The scheduler drives ``sched_regs_slide`` and ``sched_regs_slide_side``
       and the overflow store drives its occupancy and high water, but the
       register block has no ports for them yet. The snapshot clients of the
       scheduler are tied to 0 in ``sdw_top`` until the walk is built.
   * - K9
     - Order-table entries of events behind an event that finds the
       overflow store full.
     - Events of the same book already past the order table still write
       their table entries, while the model leaves them out. The book is
       stale, so this shows only as stash occupancy until the book is
       cleared.
   * - K10
     - Scrubber pass-start hazard (review finding S7) has no directed test.
     - The fix is in place and is exercised only by random traffic.
   * - K11
     - Unit reference models of the order table, ladder, overflow store and
       registers were written by the units' designers.
     - They follow the specification, not the RTL, but are not independent of
       their designers. The top-level reference model is independent.
   * - K12
     - A level holds at most 65,535 orders.
     - The order count field is 16 bits.
   * - K13
     - Review cases S1 and S2 (the ladder draining during a slide, and a
       short-lived level during a slide) are not tested at the top level.
     - The level pipeline unit test runs slides under random traffic and two
       directed spreads of 60 levels, but no top-level test aims at these
       cases.
   * - K14
     - Books overtake one another only behind a parked record.
     - No event waits once started. A record is parked only when its event
       starts a better slide while the overflow store has fewer than 64 free
       entries.
   * - K15
     - A level lost by a spill is reported with the next record of the book
       when the store had 64 or more free entries at the trigger.
     - The trigger's own record has then already left. Events of the book
       already in flight behind the trigger are applied, although the model
       treats them as events of a stale book, so their records can differ.
   * - K16
     - A modify with both changes deeper than the window that wraps a
       quantity or finds the overflow store full does not drop the book's
       next event if that event starts two cycles later.
     - The second change's result returns in S+6, after the next event's
       ladder pass in S+3 has committed.
   * - K17
     - A slide started by an append pass always takes the move engine.
     - Only event passes carry the change checks of the fast path. An append
       changes the top only when the ladder was empty.
   * - K18
     - The new scheduler paths have not been synthesized.
     - The longest new paths are the S+5 anchor release, which starts at the
       level store read, the S+6 fast path test with its 33-bit subtracts, and
       the overflow op valid, which depends on the event's commit.
   * - K19
     - The top-level ``errors`` test lists ERR_OVF_FULL as built, but its
       traffic does not fill the overflow store.
     - The test needs a case that fills the 256 entries. Until then the row
       is reported as never raised.
   * - K20
     - Events of a book held by a snapshot chunk have no latency bound.
     - A chunk holds the book's new events at the input while it reads up to
       8 levels and queues their records, as the specification's Snapshot
       Walk section states. Other books are not held. In the ``snap`` unit
       test, whose store ports answer after random delays, a chunk held its
       book for up to 109 cycles. A book that receives more beats in that
       time than the input hold buffer takes drops ``s_axis_tready``.
   * - K21
     - A starved walk record can delay event records.
     - A walk record that has waited 16 cycles takes the next free output
       beat. In the ``snap`` unit test at one event every 2 cycles with
       ``m_axis_tready`` high, 1 to 5 event records per seed (out of about
       20 walks) left one cycle later than they would have without the walk.
   * - K22
     - The walk's window search starts strictly after the anchor key.
     - Find-next cannot search from a key before the window, so a level at
       exactly the anchor key would be missed. Once anchor sliding is built
       the touch of a quiet book lies in the guard band, at least 256 keys
       above the anchor, so that key holds no level. Without sliding a level
       at the anchor key is possible.
   * - K23
     - The ``snap`` unit testbench model was written by the walk's designer.
     - Its store, find-next and overflow models follow the specification and
       the scheduler's port rules, not the RTL. The walk's top-level test is
       written independently.
