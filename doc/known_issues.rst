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
     - Events stopped by their own book's slide miss the 10-cycle latency
       target, and the wait buffer fills under full-rate traffic of other
       books.
     - The requirements exempt only the event that slides, so the target for
       these events is 10 cycles. A stopped event replays only in an odd pass
       cycle that no started event takes, or in the slot of a new event of its
       own book, which then waits behind it. At one beat every 2 cycles from
       other books no such slot exists, so a book's backlog drains one for one
       until the input pauses or the full buffer stops the input. The replays
       in even ladder cycles that refills leave are not built, because they
       need the level store slots, the write port and the second overflow slot
       in both phases. Stopped events waited up to 311 cycles in
       ``uc3_limit_move`` (seed 21, 19,966 events stopped), 1,111 in
       ``uc3_walk`` (seed 22, 99,164 stopped), 1,307 in ``errors`` (seed 4),
       621 in ``deep_refill`` (seed 29) and 7,234 in ``defer_better`` (seed
       40). The testbench prints these figures and does not fail on them.
       Because the input holds beats of every book while the buffer is full,
       ``s_axis_tready`` was low with a beat offered for 15,161 cycles in
       ``uc3_limit_move`` and 19,859 in ``uc3_walk``, and records of books
       that were not stopped came up to 35 and 92 cycles after acceptance.
       Every record of both tests equals the model. Slides of at most 4 levels
       whose trigger was not itself stopped end within 18 cycles of the
       trigger's acceptance in ``uc3_limit_move`` and within 20 in
       ``slide_dr5`` and ``stop_spill_restore``. In ``uc3_walk`` 29 of 4,980
       such slides took over 24 cycles, the longest 98.
   * - K2
     - Refills from the overflow store miss the 8-cycle figure, and a book
       whose refills wait is held back.
     - A refill from the overflow store is a find-first-after-key of the side,
       and a sliding side's refill waits whenever its search reaches a moving
       word or the overflow store. In ``deep_refill`` (seed 29) level 32
       stayed missing for up to 207 cycles after a delete or execute, records
       of books that were not stopped came up to 31 cycles after acceptance,
       and ``s_axis_tready`` was low for 361 cycles with a beat offered. Books
       1 and 4 each slid 40 times, 39 of them while the book was stopped,
       which is taken to be why book 4's bid level 32 stayed missing through
       the run of slides (read from the test's summary, not traced). Both of
       its records over 10 cycles came while other books slid (K1). The
       held-off cycles came while up to 220 events of the draining books
       waited behind their slides, which matches the full wait buffer of K1,
       but they were not traced. ``stop_sweep``
       (seed 50) refills after a full execute in 13 cycles, and the
       ``levelpipe`` unit test measures up to 14 cycles in its ovf_tail cases.
       ``switch_drain`` (seed 64) drains 3,200 sides at one book's full rate
       after an anchor switch, through the overflow store. Every record is
       exact, but 17,856 deletes left level 32 missing for more than 8 cycles
       (up to 203), the input was held off for 1,531 cycles with a beat
       offered, and 24 records of books that were not stopped came up to 15
       cycles after acceptance while other books slid. This is the third
       attempt at the figure.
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
     - The whole block misses the 400 MHz clock in synthesis.
     - ``make synth`` synthesizes each unit alone, the refill context apart
       from the scheduler, and times the joined netlist at the ASAP7 slow
       corner. On the RTL of commit 2701b07 it gave 1,794,346 cells, 182,093
       flops, 1,176 RAM macros and 911,661 um². The worst flop-to-flop slack
       is -2,373.7 ps, from the registered side of the level store's S+5
       result (``a_side_s5``) into the returned-level registers of every
       refill context. The worst path into a macro is -16,631.8 ps, from a
       refill context's slot key to a level store read address, and the worst
       path out of a macro -2,248.0 ps, from a leaf bitmap word into the same
       refill registers. Paths at macro pins are timed before any buffering,
       so those figures are pessimistic, but all three run through the refill
       contexts' multiplexers and need an RTL change. Inputs to flops have
       +896.5 ps and flops to outputs +833.9 ps. The first run, on the
       design of the previous round, failed on the same paths. The whole
       block has not been synthesized again since. The last run stopped when
       abc was killed for memory on ``sdw_ladder`` beside the layouts, and
       the units changed since then (``sdw_regs``, ``sdw_ordtab``,
       ``sdw_egress`` and the top) were synthesized again by the unit rules
       only. Two later refill changes (a slot mark on each read in flight and
       owner flags decoded as a find-next result arrives) were timed at the
       reduced size only, where ``make synth TOP=sdw_sched SDW_SIZE=reduced``
       gives -1,730.8 ps flop to flop, -2,428.0 ps input to flop and
       -1,257.2 ps flop to output, against -1,963.9, -2,548.4 and -1,382.0 ps
       before them. abc moves these figures by about 100 ps from run to run.
       This item has had more than two attempts.
   * - K5
     - Coverage and formal proofs are not built, and two mutants are waived
       without a decided proof.
     - The invariants of the requirements are asserted in simulation only. In
       the last run of ``make mutants`` 28 rows were killed and M12 and M26
       survived. M27's line is gone, and M34 was drawn in its place. M12 and
       M26 carry the two waivers. eqy left M26 undecided on the current
       find-next unit, M12's argument has not been checked against the refill
       contexts as they now stand, and the ``refill_tail_default`` bounded
       check was undecided after 15 minutes.
   * - K6
     - ``s_axis_tready`` is low in the odd cycle after a beat accepted in an
       even cycle.
     - No beat offered at one per 2 cycles is ever held off by this,
       whatever its phase. Keeping the signal high in that cycle would let a
       burst beat start 3 cycles after acceptance and break the 10-cycle
       bound.
   * - K7
     - Refill waits are bounded by holding event starts, and one-bank modify
       streams still leave refills late.
     - A refill read or overflow search refused for 4 cycles in a row raises a
       request that holds one event start, at most once every 9 cycles, so no
       refill waits more than 15 cycles (asserted). The held start delays the
       beat due in that slot by one slot, so ``modify_window`` (seed 28) has
       records at 12 cycles and 3 held-off cycles, and ``ingress_held_start`` (seed 56) records at 14 cycles. Refill contexts read levels only for
       short sides and take turns, which removed the ladder drain of one-bank
       modify rounds. ``bank_modify_rounds`` (seed 62) keeps every record
       within 8 cycles with the input never held off, but a price-changing
       modify left level 32 empty for 13 cycles, and the ``levelpipe`` case
       bank_rounds keeps a side below 34 levels for up to 117 cycles (65 with
       levels 3 ticks apart), with the ladder down to 31 levels. Appends get
       one even ladder cycle each and every modify empties a level of another
       side, so the appends have no slack. This cause was found by reasoning
       and not traced. A held slot whose two cycles begin in an even cycle also empties the next slot. ``stop_bank_modify`` (seed 52) holds the input off for 148 cycles and has records at 14 cycles.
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
     - They stay in the suite and are listed in ``dv/tb/known_failures`` with
       the class ``figures``, so ``make test`` reports them as known only
       while every record equals the model, no other check fails and no
       checker stops the run. ``uc3_limit_move``, ``uc3_walk``,
       ``slide_corners``, ``sliding_cases``, ``errors``, ``slide_dr1``,
       ``slide_flow_rate``, ``slide_refill``, ``clear_behind_defer``,
       ``empty_ladder`` and ``stop_walk`` fail on records of books that were
       not stopped over 10 cycles or on held-off input (K1). ``held_many``
       (slides of 2 levels took up to 47 cycles) and ``window_empty`` (30
       cycles) fail on the 24-cycle budget when several slides share the
       engine's ports, and ``stop_port_share`` (up to 40 cycles) when every
       other book sends price-changing modifies (K47). ``deep_refill``,
       ``stop_sweep`` and ``switch_drain`` fail on refill time and hold-back
       (K2), ``stop_bank_modify``, ``modify_window``, ``ingress_held_start``
       and ``bank_modify_rounds`` on held starts and one-bank refills (K7),
       ``stop_fast`` on K44, and ``stop_empty_reset`` on 7 held-off cycles.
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
     - A full side's first refill after it filled can take 10 cycles, and a
       sliding side's refill searches resume one cycle after the slide ends.
     - A full side searches ahead only while three refill contexts are free,
       so the ``levelpipe`` case undefined_side refills 1 of 86 levels after
       10 cycles, which that test reports as known. A pass that does not
       commit kills its side's refills only when it carried a level change.
   * - K52
     - Files above the size the team's rules allow.
     - ``sdw_sched.sv`` (1,372 lines with its port list),
       ``sdw_sched_refill.sv`` (1,023) and ``sdw_sched_refill_ctx.sv``
       (1,019) should be split, and the RTL (13,200 lines without checkers)
       is above the 7,000 to 9,000 lines the requirements expect.
   * - K54
     - Start rules at ingress leave three costs.
     - A start slot held for a refill whose two cycles begin in an even cycle refuses that cycle's start after ``s_axis_tready`` was raised, so a beat accepted then starts later than 2 cycles after acceptance. The table of Flow Control allows this. Each beat released from the hold buffer costs one
       input slot, so in the ``ingress`` unit case of a book held back and
       released in turns the input was held off for 381 of 560 cycles. A beat
       of a held-back book accepted in an odd cycle keeps ``s_axis_tready``
       low in the next even cycle, although the beat moves to the hold buffer
       then. The new path from the input beat's book field through the start
       choice to the ready flop has not been synthesized.
   * - K55
     - Some tests check less than their case suggests, and one claim rests
       on reading the RTL.
     - ``hold_release_order`` (seed 63) reached the release-order fault only
       through the undefined-type refill stall, which is mended, and hold-back
       cannot be seen at the ports, so the test no longer shows that a release
       happens. The ``ingress`` unit test covers the start order by driving
       the hold-back input. ``out_room_replay`` and ``refill_head_switch`` run
       with output backpressure, so they print latency, held-off input and
       refill time without failing on them, and their slide checks are off.
       A level read issued in a refill context's kill cycle returns in the
       next cycle, when a new context can at most be issued and its issue
       loads every slot, so the read reaches no level of the new context.
       This was read in the RTL and is not checked by an assertion. The
       scoreboard takes every worse slide of a book that has held an
       overflow level since its last clear as possibly moving levels, because
       the block decides that from a lower bound it does not expose, and it
       gives the events behind such a slide no latency bound. In
       ``switch_drain`` that leaves 113,800 of 281,600 events without one.
   * - K57
     - A side whose window levels run out while it still holds overflow levels
       gets no append for about 12 cycles.
     - The side's last refill context is capped, and no search follows a
       capped context on such a side until it has drained. The next window
       search from the horizon then comes back empty, and only after that is
       the overflow search made. Deletes at one book's full rate therefore
       show level 32 late. In ``slide_drain`` (seed 25) a wait-buffer block
       happens to cover the gap, so the test passes. An ingress change that
       let a held start slot empty only its own slot uncovered it (11 cycles)
       and was taken back. With that change ``deep_refill`` also drained book
       4's bid ladder from 32 to 11 levels with no append for 457 cycles,
       because on that side every delete slides the anchor and each anchor
       switch cancelled the context whose window search had come back empty
       before its overflow search was made. Both were traced in simulation and
       neither is mended. Why ``deep_refill`` reaches 207 cycles without that
       change was not traced (K2).
   * - K58
     - Some register fields change one or more cycles after the event they
       follow, where the Registers section names no cycle.
     - STALE, IRQ_STATUS bit 16 and ``irq`` rise 1 to 3 cycles after the
       record that carries the stale flag is queued when the error is found in
       the level pipeline, and a cycle later again when two books raise in one
       cycle, because the stale requests reach ingress one per cycle. The live
       field of STASH_LEVEL drops 1 to 2 cycles after STALE rises. CNT_SLIDE
       counts a cycle after the anchor switch, and later still when a fast
       switch meets the end of an engine's slide. STATUS.CLEAR_WAIT falls a
       cycle after SCRUB_STATUS counts the pass that ends the wait. These
       were found by reading the RTL and have not been run.
   * - K59
     - ``make gate`` has not passed on the whole block, so the release
       requirement that the netlist passes one top-level test and leaves
       reset with every control output known is unmet.
     - The last ``make synth`` left no netlist of ``sdw_ladder``,
       ``sdw_sched`` or the refill context, because abc was killed on the
       ladder. Scaled from the unit netlists, the Icarus compile of the
       1,794,346 cells needs about 19 GB and the Verilator build 32 to 47 GB,
       against the 8 GB limit of each step, so both steps would fail even
       with every netlist present. The test step passed ``reset`` with the
       top, ``sdw_regs``, ``sdw_ingress`` and ``sdw_deep`` as netlists and
       the other units in RTL. The reset step passed with the top,
       ``sdw_regs``, ``sdw_ingress``, ``sdw_egress`` and ``sdw_ordtab`` as
       netlists synthesized from commit 64b39fe and the outputs of
       ``sdw_ovf``, ``sdw_deep``, ``sdw_ladder`` and ``sdw_sched`` tied
       to 0, with every control output known in reset and for the 8,256
       cycles after release.
   * - K60
     - ``make pnr`` fails, because not every unit has a layout that meets
       the requirements.
     - ``make pnr`` lays out the eight units alone, two at full size and six
       at the reduced size (synthesis notes, Layout section). ``sdw_regs``
       and ``sdw_ingress`` pass at full size and ``sdw_ovf`` at the reduced size. The ladder is
       routed with no router violation but misses setup at WC by 9.8 ps,
       into its pass result register. The other units have no final layout.
       The egress (+3.9 ps setup after global route) was not routed in time,
       because the detailed router
       needs more than 17 GB for about 60,000 cells and the 23 GB machine
       routes one such unit at a time. The order table misses after clock
       tree synthesis (-557.2 ps setup and -759.9 ps hold at its RAM tiles,
       whose clock arrives about 440 ps after that of the flops driving
       them). The deep store misses there too (-304.0 ps, from ``a_side_s5``
       to the ``deep_sched_a_qty_s5`` output), and detailed placement first
       failed beside its register-file tiles until they were spaced apart.
       The reduced scheduler is 355,410 cells in synthesis with -2,428.0 ps
       (K4) and was not laid out. The register block's first layout missed
       setup by 43.0 ps on the stash high water's compare between an input
       and ``prdata``, and the high water moved into the order table.

Closed Items
============

The table below lists the closed items and what closed them.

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
       anything. K50 and K51 were what remained on the same tests.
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
   * - K15
     - An event starting 2 cycles behind a modify whose second change wraps a
       quantity or finds the overflow store full was applied.
     - The overflow store flags the second change's error in S+5, and the
       event is dropped in S+3 (``modify_wrap_next``, ``deep_modify_next``).
   * - K50
     - A clear right after a spill that lost levels left ERR_OVF_FULL unset.
     - The slide that loses a level now raises ERR_OVF_FULL and counts
       CNT_ERR[8] itself (``slide_loss_clear``, ``stop_ovf_full``,
       ``ovf_fill``).
   * - K51
     - Record mismatches in ``defer_errors`` and ``stop_ovf_full``.
     - Every mismatch was the side of a stale book's modify or delete, which
       the Event Side section allows to follow the beat or the order, and the
       scoreboard now accepts either. Both tests pass.
