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
     - Events of a sliding book can still wait, and slides that move levels
       miss the 24-cycle budget.
     - Events of a sliding book start during its slide. A change in a word
       that the slide moves is held (a ladder level) or deferred (a level
       below the ladder, whose record is parked) and lands once the slide
       ends. A record still waits when it is parked behind a deferred change,
       while its book is blocked because its spill could fill the overflow
       store, while its waiting context applies deferred changes, while two
       sides of its book move or another slide of it is expected, and behind
       the credit block of K33. A better slide searches and spills in rounds
       one after the other, so a slide of at most 4 levels takes about 26
       cycles from its trigger's acceptance on average, of which about 10
       pass before the decision. This is the third look at the figure, and no
       local change fits the budget. In ``uc3_walk`` (seed 22) 2,988 of
       12,879 slides of at most 4 levels took over 24 cycles (at most 59),
       2,378 records came late (at most 39 cycles, 904 of them behind a slide
       of their own book) and ``s_axis_tready`` was low for 1,821 cycles with
       a beat offered, where the design that held the sliding book had 12,381
       late records and 10,485 such cycles. ``slide_flow_rate`` (seed 34)
       gives 1,435 of 4,621 slides over 24 cycles (at most 66), 6,372 late
       records (at most 57 cycles) and 7,015 held-off cycles. In
       ``slide_dr5`` (seed 31) every record came within 8 cycles, while its
       two 4-level spills took 46 and 44 cycles.
   * - K2
     - Refills from the overflow store are slower than from the level store.
     - Overflow searches of different refill contexts overlap, each result
       returns two cycles after its grant, and a search that has waited 4
       cycles goes ahead of the move engine and held writes. In the
       ``levelpipe`` unit test (seeds 1 to 3) case ovf_pair refilled two sides
       from the overflow store with lags of up to 188 cycles (6 of 41 over 8
       cycles), and case ovf_tail with levels 4,700 ticks apart lagged more in
       2 of 3 seeds than before the overlap, which is not traced. At the top
       level the refill time is dominated by slides (K28, K34).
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
     - ``make synth`` now synthesizes each unit alone and times the joined
       netlist, because single Yosys runs of the whole block were stopped for
       lack of memory five times (flat over 10 GB, hierarchical runs after 14
       minutes to 2 h 12 min). Seven units and the top's own netlist were
       synthesized that way at full size. The scheduler's runs never ended,
       because Yosys took the refill read register ``read_ctx_q`` for a
       35-input state machine. It is now marked ``fsm_encoding = "none"``,
       and a run of the scheduler as it stood before the last changes of the
       deferred changes and anchors then passed coarse synthesis in 27
       minutes at a peak of 7.6 GB. Its technology mapping (a 209 MB netlist
       into abc) had run for over 45 minutes when this list was written, so
       the joined timing has not been run. The eight refill contexts hold
       2,461,416 of the scheduler's 2,556,661 multiplexer bits before
       mapping, in chains that each return a whole 844-bit context, and the
       park buffer writes its array at variable indices. Both should be
       restructured. Units alone (``make synth TOP=...``, slow corner) give
       the figures below. The full-size ladder (591,176 cells, 98,221 flops)
       has +1,068.4 ps from flop to flop and +180.5 ps from its pass request
       port. The deep store (114,596 cells, 4,152 flops, 1,056 macros) has
       +832.3 ps from flop to flop and +276.1 ps from its ports, because
       find-next now scans the summary for a start inside and below the
       window at once. Egress has +479 ps, regs +181 ps and ordtab +478 ps
       once nets driving the RAM macros were buffered, and ingress +1,686 ps
       from flop to flop and +130 ps overall. The overflow store (339,687
       cells, 24,486 flops) has +885.5 ps from flop to flop. Its op path
       from the scheduler's flops was estimated at about +487 ps by a
       synthesis of a simplified copy of the scheduler's placement and port
       logic. The drop of an event by a wrap found in S+5 no longer selects
       the port's owner or fields, because the wrap flag leaves the deep store
       1,373 ps after the edge, but the flag still gates the port's request,
       the ladder commit and the refill contexts, and those paths are
       untimed. Because the macros are black boxes, nets driving macro pins
       are not buffered by synthesis, and ``syn/report.sh`` lists those paths
       apart from the flop-to-flop paths. ``make pnr`` does not exist yet.
   * - K5
     - Coverage and formal proofs are not built, and the two waived mutant
       rows are not proved equivalent.
     - The invariants of the requirements are asserted in simulation only.
       ``make mutants`` runs in ``.ci/run``. Its pass in the final
       ``.ci/run`` killed 28 of the 30 rows in 509 s. M12 and M26 survive and
       carry the two waivers as equivalent by argument. eqy proved M26
       equivalent on the find-next unit before its rewrite (all 2,683
       partitions, 33 minutes), but leaves 12 of 2,751 partitions unproved on
       the current unit, and the M12 proof was stopped after 17 minutes while
       still partitioning (``make mutants-proofs``). M12's argument was
       written before the latest changes of the refill engine and has not
       been checked against them.
   * - K6
     - ``s_axis_tready`` is low in the odd cycle after a beat accepted in an
       even cycle.
     - No beat offered at one per 2 cycles is ever held off by this,
       whatever its phase. Keeping the signal high in that cycle would let a
       burst beat start 3 cycles after acceptance and break the 10-cycle
       bound.
   * - K7
     - Reserve refill time under price-changing modifies whose levels all lie
       in one bank of the level store.
     - The level store has two banks split by key bit 0, and a search now
       follows a refill context that is full while the ladder is short. This
       is the second attempt at the figure. ``modify_stream`` (seed 3) left no
       visible deficit in 19,951 modifies (11 before), and in the
       ``levelpipe`` unit test no moved level waited over 8 cycles (0 of 498,
       at most 4). A stream whose levels all lie in one bank still leaves one
       read cycle per level taken, so in the unit case modify_bank with 48
       levels every level was refilled late (398 of 398, at most 14 cycles).
       Modifies whose old and new levels both lie below the ladder can keep
       one bank busy in every cycle and hold a refill off without a bound
       (review finding B4).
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
       on the spilling event. ``double_loss`` (seed 38) fails on this with 79
       record mismatches, and CNT_ERR reads 7 after its second round where the
       model gives 6.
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
     - OVF_LEVEL's high water can differ from the model's.
     - The model takes the high water once per event in acceptance order,
       after the event's slide, as the Overflow Store section of the
       specification counts occupancy. The store counts every cycle, so a
       level that an event creates deeper than the window and its own slide
       then restores is counted, and the ``errors`` test (seed 4) reads
       0x0002_0000 where the model gives 0x0001_0000. Because other books
       pass a sliding book, a change of another book can also land before a
       spill accepted ahead of it, so the peak is lower than the model's
       (``held_many`` 141 against 144, ``slide_many_sides`` 40 against 41 in
       one phase). ``slide_corners`` reads 8 against 9, perhaps because a
       clear cancels a spill that the model counts, which is not traced. The occupancy always equals the model's. The specification
       has not decided which order the high water follows.
   * - K20
     - The walk's window search starts strictly after the anchor key.
     - The walk's find-next requests carry no ``first`` flag, and its first
       search starts at the anchor key. A level lies at the anchor key only as
       the touch, between the event that creates it and that event's slide.
       The walk waits out slides and starts its first search at least 4
       cycles after SNAP_BEGIN, so a level missed this way was created during
       the walk, which the record rules allow.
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
     - Five top-level tests fail on the slide budget, latency, held-off input
       or the OVF_LEVEL high water. They are ``uc3_limit_move``,
       ``uc3_walk``, ``slide_corners``, ``slide_drain`` and
       ``sliding_cases``.
     - They stay in the suite and are listed in ``dv/tb/known_failures``, so
       ``make test`` reports them without failing. Every record of each
       equals the model. ``uc3_limit_move`` (seed 21) matched all 790 slides
       to their pulses with CNT_SLIDE and OVF_LEVEL equal to the model, but
       403 of the 740 slides that moved at most 4 levels took over 24 cycles
       (at most 59), 2,078 records came later than 10 cycles (at most 61, 953
       of them behind a slide of their own book) and ``s_axis_tready`` was low
       for 1,845 cycles with a beat offered (K1). Before events of a sliding
       book were let through, these figures were 578 slides (at most 71),
       5,084 late records (at most 69) and 6,445 cycles. ``uc3_walk`` is
       described in K1. ``slide_corners`` (74 slides matched, 9 over 24
       cycles, at most 41, 55 late records, at most 41 cycles) reads an
       OVF_LEVEL high water of 8 where the model gives 9, and
       ``sliding_cases`` (records at most 29 cycles late) reads 21 where the
       model gives 20 (K17). In ``slide_drain`` the slowest slide took 337
       cycles, 209 records came late (at most 344 cycles, 52 behind the slide
       of their own book and 157 with no slide pending), and 74 of 211
       deletes left a visible deficit for up to 423 cycles (K34).
   * - K25
     - The FIFO's handling of a push while full and a pop while empty is
       checked only in one build of its unit test.
     - The bound checker forbids those requests, so the FIFO unit test checks
       them in a second build without the checker, which kills a write enable
       that ignores ``full``. No document states that the FIFO drops such a
       push.
   * - K26
     - ``empty_ladder`` fails on slide time.
     - Sides whose last near levels are deleted at full rate while the anchor
       slides and restores overflow levels. All 1,408 records equal the model
       and came within 8 cycles, and no ladder ran empty above levels, but 9
       of 56 slides of at most 4 levels took over 24 cycles (at most 58), and
       8 deletes left a visible deficit for up to 7 cycles (K1).
   * - K27
     - ``window_empty`` fails on slide time and latency.
     - Sides whose window empties while the overflow store holds their levels
       slide to their first overflow level. All 472 records, CNT_SLIDE (30)
       and OVF_LEVEL equal the model, but 6 of 16 slides of at most 4 levels
       took over 24 cycles (at most 142), and 4 records came late (at most 54
       cycles, K1).
   * - K28
     - ``deep_refill`` fails on refill time and latency.
     - Sides drained through levels whose deeper half lies in the overflow
       store. All 772 records equal the model and no ladder ran empty above
       levels, but 138 of 406 deletes and executes left a visible deficit for
       up to 341 cycles against the 8-cycle figure, and 106 records came late
       (at most 107 cycles). Each delete of a far level starts a slide, and
       the side's levels in the overflow store wait for that slide to end
       (K34).
   * - K31
     - A clear right behind an event with a deferred change sends that
       event's record without its level values (review finding C4).
     - The clear drops the book's deferred changes and releases their parked
       records as they stand, and its store clear removes the level the
       change needs. The clear can start 2 cycles behind the change, before
       the change is known to defer, so no ingress block can stop it. A fix
       must keep the book's levels until its deferred changes are evaluated,
       while the slide may still be moving the level between the stores.
       ``clear_behind_defer`` (seed 35) reaches it, and the checker
       ``record_released_with_levels`` stops the run at the first such round.
       Run past the checker, 32 of its 60 rounds sent the record with count
       and quantity 0.
   * - K32
     - An error found when a deferred change is applied comes after later
       events of the book (review finding C5).
     - A quantity wrap or a full overflow store found by the apply marks the
       parked record and makes the book stale, but events of the book that
       started behind the deferred one were already applied, where the model
       drops them. This is the case of K14 and K15 for deferred changes.
       ``defer_errors`` (seed 36) reaches it, and the checker
       ``no_event_applied_behind_deferred_error`` stops the run at the first
       such event. Run past the checker, it gave 24 record mismatches, some
       of them from K39.
   * - K33
     - One sliding book can hold the input of every book (review finding C7).
     - Every book is blocked at ingress while the held-write buffer, the
       deferred queue or the park buffer (16 entries each) would have fewer
       than 6 free entries, and the deferred queue applies its entries in one
       order for all sides, so an entry waits behind that of a side still
       moving. Adds at about 10 new prices during a limit move can take the
       held credit.
   * - K34
     - Levels of a sliding side outside the part of the window that both
       anchors keep are not refilled until its slide ends (review finding
       C9).
     - A sliding side refills from the keys in [max(*A*, *P*), min(*A*, *P*) +
       4,095]. The restore or spill range, the side's overflow levels, and
       sides with a held write in a store or a deferred change wait, and the
       engine kills the side's refills when it plans. ``slide_flow_rate``
       (seed 34) had 403 of 45,527 deletes and executes leave a visible
       deficit, for up to 16 cycles (435, up to 31 cycles, before sliding
       sides refilled). In ``slide_refill`` (seed 39) 85 deletes and
       executes of sliding sides left a deficit over 8 cycles (at most 37).
       K28 and K24 (``slide_drain``) show the effect on drains that reach the
       overflow store.
   * - K36
     - A held level that later drops out of the ladder could be read stale
       (review finding C3).
     - Every change of an event probes the held writes in S+3 and takes a
       held entry's level, and the checker ``held_level_never_bypassed``
       asserts in every test that no store write bypasses a waiting held
       write. ``held_drop`` (seed 37) builds the case in 16 rounds and every
       record and walk equals the model, so no failing sequence is known. It
       is not proved.
   * - K39
     - A change 2 cycles behind a better slide's trigger is placed under the
       old anchor.
     - When the spill then fills the overflow store, the trigger's record
       carries the error and the new level of the later event is kept, where
       the Window section gives the error to the event that creates the
       level. ``defer_errors`` and ``double_loss`` show it.
   * - K41
     - A level lost after the last record of its book before a clear is
       reported on no record.
     - The clear drops the lost-level mark, because a clear's record must
       carry no error of the old book, so ERR_OVF_FULL can count lower than
       the model. ``double_loss`` (seed 38) shows events applied behind a
       lost spill level (K14), with 79 record mismatches, and these hide
       whether two losses in one cycle are both counted. Both losses are kept
       per book by design, and the checkers ``lost_level_marked`` and
       ``lost_mark_kept`` hold in every test.
   * - K42
     - A refill issued in the S+4 cycle of an event with a held or deferred
       change on a side that is not sliding survives that cycle's kill.
     - Found by reasoning, and no test reaches it.
   * - K43
     - The ``deepfind`` unit test assumes the level store's leaf timing.
     - The summary bit is taken to change at the end of the update cycle and
       the leaf word one cycle later, as the Level Store and Refill section
       states, and this is not checked against ``sdw_deep``. A search that
       meets an update emptying a word of its side in its request cycle is
       checked only as a prefix of the occupied keys with the exhausted flag
       set (about 1,100 searches per seed).
