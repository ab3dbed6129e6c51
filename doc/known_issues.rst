============
Known Issues
============

.. sectnum::

Open Items
==========

The table below lists every feature not yet built, every target not yet met
or not yet measured, every test that fails, and every weakness found by
reasoning or by a probe. Each line gives the reason. Figures come from
``make test`` on fixed seeds unless another target is named.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 6 44 50

   * - ID
     - Item
     - Reason and status
   * - K1
     - Events stopped by their own book's slide wait for free pass slots, and
       the wait buffer then fills under full-rate traffic of other books.
     - A stopped event replays only in an odd pass cycle that no started
       event takes, or in the slot of a new event of its own book, which then
       waits behind it. At one beat every 2 cycles from other books no such
       slot exists, so a book's backlog drains one for one until the input
       pauses or the full buffer stops the input. The replays in even ladder
       cycles that refills leave are not built, because they need the level
       store slots, the write port and the second overflow slot in both
       phases. In ``uc3_limit_move`` (seed 21) 19,966 events were stopped
       (at most 315 cycles), ``s_axis_tready`` was low for 15,161 cycles with
       a beat offered, and 8,435 records of books that were not stopped came
       later than 10 cycles (at most 35), because the input block holds beats
       of every book in the skid buffer. ``uc3_walk`` (seed 22, 300,000
       events) stopped 100,911 events (at most 1,037 cycles) and held the
       input off for 20,073 cycles. Every record of both tests equals the
       model. Slides of at most 4 levels whose trigger was not itself stopped
       end within 18 cycles of the trigger's acceptance in
       ``uc3_limit_move`` and within 20 in ``slide_dr5`` and
       ``stop_spill_restore``. ``defer_better`` (seed 40) has
       stopped events that waited up to 7,234 cycles, and ``errors`` (seed 4)
       keeps book 9 stopped from event 9,932 on (5,711 events, up to 1,307
       cycles).
   * - K2
     - Refills from the overflow store miss the 8-cycle figure.
     - A refill from the overflow store is a find-first-after-key of the side.
       In the ``levelpipe`` unit test the cases ovf_tail without slides reach
       14 cycles (5 of 13 over 8) and ovf_pair reaches 188 cycles, where the
       refills wait for slides of their side. The cause of the 14 cycles is
       not traced. ``deep_refill`` fails on this (up to 11 cycles before it
       stops on held-off input). This is the third attempt at the figure.
   * - K3
     - A snapshot walk has no time limit.
     - The walk holds no book. It reads in cycles that events, refills and
       slides leave, and a walk record normally takes only an output beat that
       no event record needs, so a walk advances only as traffic allows. It
       also waits while a slide of the side it walks is pending. In the
       ``snap`` unit test (seeds 1 to 4) walks took 321 to 371 cycles on
       average and at most 2,501, and with ``m_axis_tready`` high no event
       record was delayed.
   * - K4
     - ``make synth`` of the whole block has not completed, so no timing
       figure for the whole block exists.
     - ``make synth`` synthesizes each unit alone, the refill context apart
       from the scheduler, and times the joined netlist. On the design before
       the slide rebuild the scheduler without its contexts gave 350,314
       cells and 27,023 flops, and with its eight old contexts 1,219,450
       cells and -14,404.5 ps of setup slack, through about 435 chained cells
       of one context (``make synth-unit UNIT=sdw_sched``). The rebuilt refill
       contexts hold 77,208 multiplexer bits where the old ones held
       4,316,888, but the mapping of the rebuilt refill engine did not finish
       in 79 minutes at 8.8 GB. The overflow store, level store and ladder
       were not synthesized again, the rebuilt scheduler was not synthesized,
       and the joined timing has not run. Earlier unit figures (slow corner):
       ladder +1,068.4 ps and deep store +832.3 ps from flop to flop, egress
       +479 ps, regs +181 ps, ordtab +478 ps, ingress +130 ps overall. The
       wait buffer alone has +532.6 ps overall and the high-water unit
       +781.8 ps (``make synth TOP=...``). ``make pnr`` does not exist yet.
       This item has had more than two attempts.
   * - K5
     - Coverage and formal proofs are not built, and the mutant table is not
       fully run on the rebuilt design.
     - The invariants of the requirements are asserted in simulation only.
       M25 and M30 left the table with the refill context's rewrite, and M32
       and M33 were drawn on the rebuilt design and are killed. On the
       rebuilt design 18 rows were killed and the 10 rows of the ingress,
       overflow store, ladder and register units were not run again, because
       their files and tests did not change (``make mutants`` runs all 30 in
       CI). M12 and M26 carry the two waivers and both survive. eqy left M26 undecided on the current find-next unit, and
       M12's argument has not been checked against the rebuilt refill
       contexts. The ``refill_tail_default`` bounded check was undecided
       after 15 minutes.
   * - K6
     - ``s_axis_tready`` is low in the odd cycle after a beat accepted in an
       even cycle.
     - No beat offered at one per 2 cycles is ever held off by this,
       whatever its phase. Keeping the signal high in that cycle would let a
       burst beat start 3 cycles after acceptance and break the 10-cycle
       bound.
   * - K7
     - Refill waits are bounded by holding event starts.
     - A refill read or overflow search refused for 4 cycles in a row raises
       a request that holds one event start, at most once every 9 cycles, so
       no refill waits more than 15 cycles (asserted). The held start can
       hold ``s_axis_tready`` low. A stream whose levels all lie in one bank
       still leaves one read cycle per level taken, so the ``levelpipe`` case
       modify_bank with 48 levels refills every level late (at most 14
       cycles). ``stop_bank_modify`` (seed 52) fails on refill time, and
       ``modify_window`` (seed 28), which passed before the bound was added,
       now fails because a held start delays records of other books to 12
       cycles and holds the input off for 3 cycles.
   * - K8
     - The anchor release case is reproduced at unit level only.
     - The ``levelpipe`` cases ovf_gap and ovf_tail drain sides whose last
       levels lie only in the overflow store at the full rate, with events
       arriving while refills are in flight. The top-level ``empty_ladder``
       test reaches the case and fails on latency (K24).
   * - K9
     - Order-table entries of a book made stale by the level pipeline count
       as live until its stale flag reaches the order table.
     - Ways and stash entries of a stale book count as free, as those of an
       old epoch do, and a stale book's later events no longer write the
       table. A book made stale by ERR_OVF_FULL or ERR_QTY_OVF is seen as
       stale by the order table a few cycles after the causing event, while
       the model makes it stale at once. No top-level test has one book take
       a stale book's ways or stash entries. Only the model's self-test and
       the ``ordtab`` unit test cover it.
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
       registers, snapshot walk, slide engine, wait buffer and high water
       were written by the units' designers.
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
   * - K15
     - A modify with both changes deeper than the window that wraps a
       quantity or finds the overflow store full does not drop the book's
       next event if that event starts two cycles later.
     - The second change's result returns in S+6, after the next event's
       ladder pass in S+3 has committed. The wrap flag of level store slot A
       still drops the next event of the book combinationally in S+3, so the
       flag's path from the macro is untimed (K4).
   * - K17
     - The OVF_LEVEL high water can exceed the store's 256 entries.
     - The high water is taken over per-book counts that change only at the
       book's records, as the specification defines it, so it equals the
       model in every test. Counts of different books are taken at different
       records, and an entry that an event takes and its own slide frees
       again counts until the book's next record, so the sum can pass the
       store size (``defer_better`` reads 84 where the store never held more
       than 7). The field saturates at 511.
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
     - Which events are stopped is inferred by the testbench, and slide time
       is measured at an internal net.
     - The scoreboard counts a book as stopped from the acceptance of a
       trigger whose slide moves levels until that slide's pulse of
       ``sched_regs_slide`` inside ``sdw_top``, and behind any stopped event
       of the book still without its record. It takes a worse slide as
       moving whenever its book has held an overflow level since its last
       clear, which is wider than the design's rule, so some events that the
       design does not stop escape the 10-cycle check. Slides triggered by a
       stopped event are printed apart and not checked against 24 cycles.
   * - K23
     - The ladder's registered write-back has had no independent review.
     - The pass result is written back one cycle later with a same-book
       bypass. It keeps the ports and the stage plan, and its unit test
       counts chained passes and selections taken from the result register.
   * - K24
     - Top-level tests that fail on figures.
     - They stay in the suite and are listed in ``dv/tb/known_failures``, so
       ``make test`` reports them without failing. Every record of each
       equals the model except in the two tests of K51. ``uc3_limit_move``,
       ``uc3_walk``, ``slide_corners``, ``sliding_cases``, ``errors``,
       ``slide_dr1``, ``slide_flow_rate``, ``slide_refill``,
       ``clear_behind_defer``, ``empty_ladder`` and ``stop_walk`` fail on
       records of books that were not stopped over 10 cycles or on held-off
       input (K1). ``held_many`` (slides of 2 levels took 27 to 47 cycles)
       and ``window_empty`` (30 cycles) fail on the 24-cycle budget when
       several slides share the engine's ports, and ``stop_port_share`` (25
       and 40 cycles) when every other book sends price-changing modifies
       (K47). ``deep_refill`` and ``stop_sweep`` fail on refill time (K2),
       ``stop_bank_modify`` and ``modify_window`` on the refill's held
       starts (K7), ``stop_fast`` on K44, and ``stop_empty_reset`` on 7
       held-off cycles and one record of 15 cycles.
   * - K25
     - The FIFO's handling of a push while full and a pop while empty is
       checked only in one build of its unit test.
     - The bound checker forbids those requests, so the FIFO unit test checks
       them in a second build without the checker, which kills a write enable
       that ignores ``full``. No document states that the FIFO drops such a
       push.
   * - K43
     - The ``deepfind`` unit test assumes the level store's leaf timing, and
       no unit test reads the engine's leaf-word port.
     - The summary bit is taken to change at the end of the update cycle and
       the leaf word one cycle later, as the Level Store and Refill section
       states, and this is not checked against ``sdw_deep``. The engine's
       leaf reads are checked only through the ``move`` unit test, which runs
       the real level store.
   * - K44
     - A worse slide that moves nothing can stop its book.
     - The decision compares the arriving range with a registered lower bound
       of the side's best overflow key, which an overflow delete does not
       raise. A slide judged to move levels then runs an engine context that
       restores nothing, and the book's events wait (K1). How often this
       happens is not measured. A better slide whose trigger creates a level
       better than the old window also runs an engine context, which writes
       that level once its word is free, so ``stop_fast`` (seed 49) sees 18
       events 2 slots behind such slides at 16 cycles.
   * - K45
     - Events behind a refill append into an empty ladder of their book wait
       like stopped events.
     - Such an append can set the top and switch the anchor after the book's
       next event was placed, so that event is pushed into the wait buffer
       and placed again when it replays.
   * - K46
     - The drain block of a book with a short ladder still holds its beats at
       ingress.
     - A book is blocked at ingress while one of its sides has fewer than 4
       ladder levels, an unfinished refill and more levels than its ladder
       holds. Beats of other books pass, so the order table sees events of
       different books in another order than their acceptance, and stash
       placement can then differ from the model. No test has shown it.
   * - K47
     - The slide engine's port shares are not the architecture's.
     - Engine writes take store slot B in even cycles that the event leaves,
       and no event write buffer exists, so a restore writes one level every
       2 cycles and a restore of more than 4 levels takes over 24 cycles
       (move unit test: 5 levels in 26 cycles). Engine leaf reads hold
       find-next starts for one cycle. When the store is full during a
       spill, a shallower level can be kept after a deeper one was lost in
       two cases: another book frees an overflow entry during the spill, or
       the event before the trigger adds a leaving level that lands in S+5.
       The book is made stale in both.
   * - K48
     - Pending slides start lowest side first.
     - A side whose slide finds all four contexts busy waits with no fairness
       bound among pending sides. ``stop_many_books`` reports the fifth
       slide's time only.
   * - K49
     - Every event pass that does not commit kills its side's refill
       contexts, and a sliding side's refill searches resume one cycle after
       the slide ends.
     - Both cost refill time on error paths and after slides only.
   * - K50
     - A clear right after a spill that lost levels leaves ERR_OVF_FULL
       unset.
     - The lost level is reported on the book's next record, and a clear's
       record carries no error of the old book, so the sticky error of the
       loss is never raised, which the requirements' rule for a full overflow
       store does not allow.
   * - K51
     - Record mismatches in ``defer_errors`` and ``stop_ovf_full``.
     - ``defer_errors`` (seed 36) has 14 record mismatches in 1,400 records
       and ``stop_ovf_full`` (seed 45) one, where its spill lost no level
       because the store was not full when the spill inserted. Neither was
       traced this round, so a data fault is not excluded.
   * - K52
     - Files above the size the team's rules allow.
     - ``sdw_sched.sv`` (1,385 lines with its port list) and
       ``sdw_sched_refill_ctx.sv`` (952 lines) should be split, and the RTL
       (about 12,800 lines without checkers) is above the 7,000 to 9,000
       lines the requirements expect.

Closed Items
============

The table below lists the items that the rebuild of the slide path closed
and what closed them.

.. list-table:: Closed items
   :header-rows: 1
   :widths: 6 44 50

   * - ID
     - Item
     - Closed by
   * - K14
     - A level lost by a spill was reported with the book's next record only
       when other books took many overflow entries.
     - A spill's lost level is now always reported on the book's next
       record, and events of the book wait behind the slide.
       ``double_loss`` passes with every record exact.
   * - K16
     - The fast path of an append pass.
     - The decision runs on every pass against registered bounds (K45 gives
       the one remaining rule for appends).
   * - K26, K27, K28
     - ``empty_ladder``, ``window_empty`` and ``deep_refill`` failed on slide
       and refill time.
     - They now fail on the items of K24, K1 and K2 and are listed there.
   * - K31, K32, K36, K39, K41, K42
     - Faults of held writes, deferred changes, parked records and placement
       against two anchors.
     - The held-write buffer, deferred queue, park buffer and placement
       against two anchors were removed. Every change is placed against one
       anchor, and an event of a sliding book waits before it changes
       anything. K50 and K51 are what remains on the same tests.
   * - K33
     - One sliding book could hold the input of every book through the
       credit block.
     - The per-book credit block was removed. The input now stops only when
       the shared wait buffer is full (K1).
   * - K34
     - Levels of a sliding side outside the shared window part were not
       refilled until the slide ended.
     - A stopped book's events no longer drain its ladder during the slide,
       so its reserve need not be refilled then. Refill time after slides is
       part of K2 and K49.
