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
     - Events of a book whose slide moves levels lose the 10-cycle bound, and
       such slides miss the 24-cycle budget.
     - The book is held at ingress from the slide's decision to its anchor
       switch. Events of other books keep starting, and a slide with nothing
       to move holds nothing. Holding a beat costs its start slot, so with
       input at exactly one beat every 2 cycles the held beats are caught up
       only in input gaps and ``s_axis_tready`` can fall. The move engine has
       four slide contexts, one side each. A context plans once the book's
       events have written, overlaps the spill's reads and overflow inserts,
       and keeps four restore takes open. Restore writes use slot B in even
       cycles only. This is the second attempt at the budget. In the
       ``levelpipe`` unit test (``make test``, seeds 1 to 3) a slide of at
       most 4 levels took up to 23 cycles from its S+6 decision to the anchor
       switch (36 before the contexts), which is about 31 cycles from the
       trigger's acceptance, and the largest spill took 313 cycles. Slides
       running at once were not exercised there. The top-level figures are in
       K24.
   * - K2
     - Refills from the overflow store are slower than from the level store.
     - A window search that comes back exhausted while the side has overflow
       levels continues with an overflow search, one at a time for every side,
       in cycles that events, the move engine and held writes leave on the
       overflow store's port, with no bound on its wait. In the ``levelpipe``
       unit test (seeds 1 to 3) the reserve was refilled from the overflow
       store within 10 to 16 cycles outside slides, against the 8-cycle
       figure. ``ovf_recovery`` passes.
   * - K3
     - A snapshot walk has no time limit.
     - The walk holds no book. It reads in cycles that events, refills and
       slides leave, and a walk record normally takes only an output beat that
       no event record needs, so a walk advances only as traffic allows. It
       also waits while a slide or held write of the side it walks is pending.
       In the ``snap`` unit test (seeds 1 to 4) walks took 321 to 371 cycles
       on average and at most 2,501, and with ``m_axis_tready`` high no event
       record was delayed.
   * - K4
     - ``make synth`` of the whole block has not completed, so no timing
       figure for the whole block exists.
     - A flat run needed over 10 GB. A hierarchical run
       (``SYNTH_HIERARCHICAL=1``) of the design before anchor sliding was
       stopped after 2 h 12 min, with 26 of its 28 modules through abc,
       because the machine ran out of memory while other builds ran. A third
       hierarchical run, of the design with anchor sliding, was stopped after
       65 minutes in technology mapping for the same reason. Units were
       synthesized alone with the same configuration (``make synth TOP=...``,
       slow corner): egress +479 ps, regs +181 ps and ordtab +478 ps once nets
       driving the RAM macros were buffered; ingress with its hold buffer +130
       ps overall and +1,686 ps from flop to flop, its worst path running from
       port to port. The overflow store (339,687 cells, 24,486 flops) has
       +885.5 ps from flop to flop and +532.8 ps overall. Its worst path
       starts at its op port, which the scheduler drives through a mux without
       a register, so in the block that path crosses both units and the
       scheduler's share of it has not been timed. The ladder, since its pass
       result was registered, was synthesized only with 2 of its 16 books:
       +1,068 ps from flop to flop and +169 ps from the pass request ports,
       which carry the 40% port delay in a unit run. The deep store missed by
       1,531 ps in find-next before that scan was rewritten. Neither the deep
       store with its two banks, the scheduler with its slide contexts, nor
       the full-size ladder has been synthesized since. Path figures taken
       before the path report kept the worst path over every path group have
       not been rederived. Because the macros are black boxes, nets driving
       macro pins are not buffered by synthesis, and ``syn/report.sh`` lists
       those paths apart from the flop-to-flop paths. ``make pnr`` does not
       exist yet.
   * - K5
     - Coverage and formal proofs are not built, and ``make mutants`` is not
       run by ``.ci/run``.
     - The invariants of the requirements are asserted in simulation only. Of
       the 30 mutants in ``dv/mutants``, M12 (refill tail default) and M26
       (find-next first-word default) survive and carry the two allowed
       waivers, as equivalent by the reasoning in the mutant table. Their eqy
       proofs (``make mutants-proofs``) are undecided. The M12 proof wrapper
       does not match the refill ports changed since, so it does not build. A
       whole ``make mutants`` pass has not been run or timed since the rows
       were found again by text. M27 awaits a level pipeline run that passes
       unmutated within the runner's time limit, and 22 rows keep verdicts
       from earlier runs (see the mutant table). The RTL has changed since
       those runs.
   * - K6
     - ``s_axis_tready`` is low in the odd cycle after a beat accepted in an
       even cycle.
     - No beat offered at one per 2 cycles is ever held off by this,
       whatever its phase. Keeping the signal high in that cycle would let a
       burst beat start 3 cycles after acceptance and break the 10-cycle
       bound.
   * - K7
     - Reserve refill time under price-changing modifies.
     - The level store is split into two banks by key bit 0, and a refill read
       takes the bank that the event read of its cycle leaves. This is the
       first attempt at the figure. In ``modify_stream`` (seed 3) 11 of 19,951
       price-changing modifies left fewer than 32 visible levels while the
       side held 48, and the longest such stretch lasted 11 cycles. With one
       bank, 19,945 did, for up to 39,893 cycles. Every record was exact. The
       requirement's 8-cycle figure covers deletes and executes, which met it
       in ``drain`` (at most 3 cycles). In the ``levelpipe`` unit test a moved
       level was still refilled up to 16 cycles late (130 to 152 of 498 over 8
       cycles), and the cause is not traced. A refill context offers only its
       first unread level of each bank, so a modify stream whose keys all fall
       in one bank can still hold a refill off (review finding B4).
   * - K8
     - The anchor release case is reproduced at unit level only.
     - The ``levelpipe`` cases ovf_gap and ovf_tail drain sides whose last
       levels lie only in the overflow store at the full rate, with events
       arriving while refills are in flight. Every result equals the unit's
       model, the settled ladder equals the model's best 34 levels, and no
       book goes stale. The top-level ``empty_ladder`` test reaches the case
       and fails (K26).
   * - K9
     - Order-table entries of events behind an event that finds the overflow
       store full.
     - Events of the same book already past the order table still write
       their table entries, while the model leaves them out. The book is
       stale, so this shows only as stash occupancy until the book is
       cleared.
   * - K10
     - The scrubber pass-start hazard (review finding S7) is tested by a
       sweep whose sensitivity is limited.
     - The ``ordtab`` unit test writes a set of book 12 in one of the first
       three sets of half 0 and clears the book 0 to 14 cycles before a pass
       completes, in 24 rounds, then wraps the book's epoch and adds the old
       ID again. A way left behind the pass would sit in a set that the next
       pass reads in its first few cycles, usually before the wrapping clear
       is released, so the sweep would miss most such faults.
   * - K11
     - Unit reference models of the order table, ladder, overflow store,
       registers and snapshot walk were written by the units' designers.
     - They follow the specification, not the RTL, but are not independent of
       their designers. The top-level reference model is independent.
   * - K12
     - A level holds at most 65,535 orders.
     - The order count field is 16 bits.
   * - K13
     - Review cases S1 and S2 (the ladder draining during a slide, and a
       short-lived level during a slide) are checked at the top level only
       through records.
     - ``slide_drain`` and case S2 of ``slide_corners`` check every record
       and then empty the book so that every level shows as the touch. They
       take no snapshot.
   * - K14
     - A level lost by a spill is reported with the book's next record when
       other books take more than 64 overflow entries between the trigger and
       the spill.
     - The record of a better slide is parked when the overflow occupancy plus
       the side's levels outside the overflow store exceeds 192, one cycle
       before the trigger. Events of the book already started behind the
       trigger are applied, where the model treats them as events of a stale
       book (review finding A10). ``ovf_fill`` reports all three of its spills
       on the spilling event.
   * - K15
     - A modify with both changes deeper than the window that wraps a
       quantity or finds the overflow store full does not drop the book's
       next event if that event starts two cycles later.
     - The second change's result returns in S+6, after the next event's
       ladder pass in S+3 has committed.
   * - K16
     - An append pass takes the fast path only while no event of its book is
       between its start and its last store write.
     - The fast path's change checks cover only the events of an event pass,
       and an append can meet events of its book at any stage, so otherwise it
       takes the move engine. How often appends take the fast path is not
       measured.
   * - K17
     - OVF_LEVEL's high water can exceed the model's.
     - The model takes the high water once per event, after the event's
       slide, as the Overflow Store section of the specification counts
       occupancy. The store counts every cycle, so a level that an event
       creates deeper than the window and its own slide then restores is
       counted. The ``errors`` test (seed 4) reads 0x0002_0000 where the
       model gives 0x0001_0000.
   * - K18
     - A held write left deeper than the window waits for the overflow store's
       port without a bound.
     - Such an entry is moved to the overflow store in a cycle that events and
       the move engine leave on that port. A bound checker asserts that an
       entry leaves within 64 cycles in which held writes are enabled once its
       key has a store, and it fires in ``ovf_fill`` (seed 23) at 51,619 ns,
       while one book fills the overflow store at the full rate. Whether the
       entry was starved of the port or kept retrying against a full store has
       not been traced. No other test reaches the move, its loss into a full
       store, or the redirect of an overflow change onto a waiting entry.
   * - K19
     - ``sdw_sched.sv`` holds more than 600 lines of logic (1,453 lines), and
       ``sdw_sched_refill.sv``, ``sdw_sched_refill_ctx.sv``, ``sdw_snap.sv``
       and ``sdw_ordtab.sv`` are near that size.
     - The event path, the overflow port, the level totals, the stale
       requests and the anchors are in one module. The slide trigger, the
       move engine and its contexts, held writes and parked records are
       already split out.
   * - K20
     - The walk's window search starts strictly after the anchor key.
     - Find-next cannot search from a key before the window. A level lies at
       the anchor key only as the touch, between the event that creates it and
       that event's slide. The walk waits out slides and starts its first
       search at least 4 cycles after SNAP_BEGIN, so a level missed this way
       was created during the walk, which the record rules allow.
   * - K21
     - A book cleared often under full-rate traffic holds the input.
     - In ``many_clears`` (40 clears of book 1 in 161,917 events) the input
       was held off for 13,309 cycles and a record waited 9,908 cycles,
       because a clear waits while its book has been cleared 15 times since
       the start of the last completed pass, and a pass takes 25,000 to
       54,000 cycles at the full rate. This follows the specification's
       Epoch Reuse section. The test reports stalls and latency and does not
       check them.
   * - K22
     - A late record's cause is inferred, and slide latency is measured at an
       internal net.
     - The slide tests list every record over 10 cycles with the slides of
       its own and of other books pending when it was accepted, and do not
       tell apart the specification's exception for a record that waits for a
       refill. They take the end of a slide from the pulse of
       ``sched_regs_slide`` inside ``sdw_top`` and match pulses to the
       model's slides in order per book side.
   * - K23
     - The ladder's registered write-back has had no independent review.
     - The pass result is written back one cycle later with a same-book
       bypass. It keeps the ports and the stage plan, and its unit test
       counts chained passes and selections taken from the result register.
   * - K24
     - Five top-level tests fail on the slide budget, latency or held-off
       input, and ``ovf_fill`` stops on a checker. They are
       ``uc3_limit_move``, ``uc3_walk``, ``slide_corners``, ``slide_drain``,
       ``sliding_cases`` and ``ovf_fill``.
     - They stay in the suite and are listed in ``dv/tb/known_failures``, so
       ``make test`` reports them without failing. The failures they print
       are late records, slow slides and held-off input.
       ``uc3_limit_move`` (seed 21) matched all 790 slides to their pulses, but 578 of the 740 slides that moved at
       most 4 levels took over 24 cycles (at most 71), 5,084 records came
       later than 10 cycles (at most 69, 3,141 of them behind a slide of their
       own book) and ``s_axis_tready`` fell (K1). ``uc3_walk`` (seed 22)
       matched all 12,952 of the model's slides,
       with CNT_SLIDE and OVF_LEVEL (51, high water 70) equal to the model,
       but 3,637 slides took over 24 cycles (at most 79), 12,381 records were
       late (at most 55) and ``s_axis_tready`` fell (K1). ``slide_corners``
       (74 slides matched, 15 over 24 cycles, at most 47), ``slide_drain`` (a
       spill of 128 levels held its book for 341 cycles) and ``sliding_cases``
       fail on records of their own book held behind a slide and on held-off
       input (K1). ``ovf_fill`` (seed 23) stops at 51,619 ns on
       the held-write wait checker (K18), after its first ERR_OVF_FULL was
       reported as the model predicts.
   * - K25
     - The FIFO's handling of a push while full and a pop while empty is
       checked only in one build of its unit test.
     - The bound checker forbids those requests, so the FIFO unit test checks
       them in a second build without the checker, which kills a write enable
       that ignores ``full``. No document states that the FIFO drops such a
       push.
   * - K26
     - ``empty_ladder`` fails on latency and held-off input.
     - Sides whose last near levels are deleted at full rate while the anchor
       slides and restores overflow levels. All 1,408 records equal the model,
       no ladder ran empty above levels, and CNT_SLIDE and OVF_LEVEL equal the
       model, but 10 records came late (at most 19 cycles), 20 deletes left a
       visible deficit for up to 7 cycles, and ``s_axis_tready`` fell (K1).
   * - K27
     - ``window_empty`` fails on slide time and latency.
     - Sides whose window empties while the overflow store holds their levels
       slide to their first overflow level. All 472 records, CNT_SLIDE (30)
       and OVF_LEVEL equal the model, but slides that moved 1 level took up to
       144 cycles, 4 records came late (at most 54 cycles) and
       ``s_axis_tready`` fell (K1).
   * - K28
     - ``deep_refill`` fails on refill time and latency.
     - Sides drained through levels whose deeper half lies in the overflow
       store. All 772 records equal the model and no ladder ran empty above
       levels, but 75 of 406 deletes and executes left a visible deficit for
       up to 103 cycles against the 8-cycle figure, because refills from the
       overflow store search one at a time (K2), and 121 records came late (at
       most 99 cycles, K1).
   * - K29
     - The held-write buffer can overflow, and a held write moved to the
       overflow store can race a worse slide (review findings B1 and B2).
     - Held writes drain only while no slide context moves levels, so during a
       long slide new best levels of more than 8 other books find the buffer
       full and are dropped without an error. A held entry moved to the
       overflow store while a fast worse slide passes its checks can leave the
       store holding a key inside the window. Both are data corruption, shown
       by reasoning and not reproduced by any test.
   * - K30
     - A slide decided after the engine took its side's target can be lost
       (review finding B3).
     - The slot that keeps such a slide is shared by every side, so a second
       side's held-back slide overwrites the first, and a decision in the
       cycle a context takes the target rewrites a target already taken. The
       side keeps an anchor whose guard band does not hold its touch until its
       next event.
