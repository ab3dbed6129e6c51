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
     - The snapshot walk is not built.
     - SNAP_CTRL, SNAP_STATUS and CNT_SNAPSHOT read 0. The snapshot records
       are specified but never sent.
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
       short-lived level during a slide) are tested at the top level only
       through records.
     - ``slide_drain`` and case S2 of ``slide_corners`` check every record
       and then empty the book so that every level shows as the touch. A
       snapshot check waits for the walk.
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
     - The directed part of the ``errors`` test holds the input.
     - Its window cases now slide, and with the traffic of one book at a
       time the hold buffer fills, so ``s_axis_tready`` falls for 20
       cycles and the paced test fails. ERR_OVF_FULL is raised by a directed
       fill of the store and ERR_WINDOW is never raised.
   * - K20
     - The slide tests ``uc3_limit_move``, ``uc3_walk``, ``ovf_fill``,
       ``slide_corners`` and ``slide_drain`` fail.
     - Run on the merged scheduler with every register starting at 0
       (``+verilator+rand+reset+0``), every record of ``uc3_limit_move``,
       ``slide_corners`` and ``slide_drain`` equals the model, and
       ``uc3_limit_move`` matches all 790 slides to pulses in order. The
       tests fail on the slide budget (716 of 740 slides of at most 4 levels
       over 24 cycles, at most 75), on 766 late records of events that slide
       nothing (at most 84 cycles, 507 of them in books that were not
       sliding), on held-off input, and on OVF_LEVEL and CNT_SLIDE (K8).
       ``slide_corners`` sees 31 pulses for 74 model slides. ``ovf_fill``
       misses the stale flag on the record of a spill that fills the store
       (events 5,960 and 12,963). ``uc3_walk`` stops on the bound checker
       ``ovf_deeper_than_window`` after about 364,000 cycles.
   * - K23
     - The merged design depends on its initial state.
     - From random initial state, as every top-level test runs, the first
       events of several books never get a record and the input stops
       within 40 events (``uc1_mixed`` seed 1: the add of book 9 accepted
       at cycle 8,212). From an all-zero state 3,000 events of
       ``uc1_mixed`` pass. OVF_LEVEL, CNT_SLIDE and SNAP_STATUS read nonzero
       values without any cause, so they are not reset either.
   * - K21
     - A late record's cause is inferred, not observed.
     - The slide tests list every record over 10 cycles with the slides of
       its own and of other books pending when it was accepted. The
       specification's exception for a record that waits for a refill while
       a sliding side's ladder is empty is not told apart, so such a record
       fails the test.
   * - K22
     - Slide latency is measured at an internal net.
     - The slide tests take the end of a slide from the pulse of
       ``sched_regs_slide`` inside ``sdw_top``, not from a port, and match
       pulses to the model's slides in order per book side. A design that
       merges or splits anchor moves fails the match and CNT_SLIDE.
