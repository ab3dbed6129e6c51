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
     - Events of a book whose slide moves levels lose the 10-cycle bound,
       and such slides miss the 24-cycle budget.
     - The book is held at ingress while the move engine works on it. Events
       of other books keep starting, and a slide with nothing to move holds
       nothing. Holding a beat costs its start slot, so with input at exactly
       one beat every 2 cycles the held beats are caught up only in input
       gaps and ``s_axis_tready`` can fall. One engine serves every book, so
       slides that move levels in several books run one after another. In
       the ``levelpipe`` unit test (``make test``, seeds 1 to 3) an engine
       slide that moved at most 4 levels took up to 36 cycles from its S+6
       decision to the anchor switch, and a spill of about 40 levels took
       394 cycles. The top-level slide tests measure the same (K24).
   * - K2
     - Refills do not search the overflow store.
     - A refill that finds the window exhausted while the side still has
       overflow levels keeps the horizon and searches again. A ladder that
       empties while its side has levels only in the overflow store shows the
       side empty, and no slide starts because the ladder has no top. The
       ladder then no longer equals the best levels of both stores. No test
       run here reached this state.
   * - K3
     - Events of a book held by a snapshot chunk have no latency bound.
     - A chunk holds the book's new events at the input while it reads up to
       8 levels and queues their records. Other books are not held. In the
       ``snap`` unit test, whose store ports answer after random delays, a
       chunk held its book for up to 109 cycles. A book that receives more
       beats in that time than the input hold buffer takes drops
       ``s_axis_tready``. A walk record that has waited 16 cycles takes the
       next free output beat, so in that test 1 to 5 event records per seed
       (about 20 walks) left one cycle later than without the walk.
   * - K4
     - ``make synth`` of the whole block has not completed, so no timing
       figure for the whole block exists.
     - A flat run needed over 10 GB. A hierarchical run
       (``SYNTH_HIERARCHICAL=1``) of the design before anchor sliding was
       stopped after 2 h 12 min, with 26 of its 28 modules through abc,
       because the machine ran out of memory while other builds ran. A
       third hierarchical run, of the design with anchor sliding, was
       stopped after 65 minutes in technology mapping for the same reason.
       Units
       were synthesized alone with the same configuration (``make synth
       TOP=...``, slow corner): egress +479 ps, regs +181 ps and ordtab
       +478 ps once nets driving the RAM macros were buffered; ingress with
       its hold buffer +130 ps overall and +1,686 ps from flop to flop, its
       worst path running from port to port. The ladder, since its pass
       result was registered, was synthesized only with 2 of its 16 books:
       +1,068 ps from flop to flop and +169 ps from the pass request ports,
       which carry the 40% port delay in a unit run. The deep store missed by
       1,531 ps in find-next before that scan was rewritten, and neither it,
       the scheduler with its slide engine, nor the overflow store has been
       synthesized since. Because the macros are black boxes, nets driving
       macro pins are not buffered by synthesis; ``syn/report.sh`` lists those
       paths apart from the flop-to-flop paths. ``make pnr`` does not exist
       yet.
   * - K5
     - Coverage and formal proofs are not built, and ``make mutants`` is not
       run by ``.ci/run``.
     - The invariants of the requirements are asserted in simulation only.
       Of the 30 mutants in ``dv/mutants``, M12 (refill tail default) and
       M26 (find-next first-word default) survive and carry the two allowed
       waivers, as equivalent by the reasoning in the mutant table. Their
       eqy proofs (``make mutants-proofs``) are undecided. For M26 the valid,
       tag and count outputs are proved and the key and exhausted outputs
       are open, and the M12 proof has not reached its solver. M19 is killed
       by an idle-search check of the ``levelpipe`` unit test, which no
       record-level check would see. A full ``make mutants`` run has not been
       timed on an idle machine, and the runs since the table's last full
       pass have rechecked only some rows (see the mutant table). The RTL has
       changed since, so several rows' lines have moved or gone.
   * - K6
     - ``s_axis_tready`` is low in the odd cycle after a beat accepted in an
       even cycle.
     - No beat offered at one per 2 cycles is ever held off by this,
       whatever its phase. Keeping the signal high in that cycle would let a
       burst beat start 3 cycles after acceptance and break the 10-cycle
       bound.
   * - K7
     - Reserve refill time under price-changing modifies.
     - In ``modify_stream`` 18,925 of 18,991 price-changing modifies left
       fewer than 32 visible levels while the side held 48, and the longest
       such stretch lasted 3,679 cycles, because each modify takes the spare
       store read. Every record was exact. The requirement's 8-cycle figure
       covers deletes and executes. Those met it in every passing top-level
       test (at most 3 cycles, in ``drain``), and missed it in the slide
       tests where levels wait in the overflow store (K2, K24).
   * - K8
     - The anchor release case has not been reproduced.
     - Per-side level totals now release an empty side's anchor with the
       event that empties it. The ``anchor_release`` test (24 cases of sides
       emptied at full rate, then an add 5,000 ticks away) passes, but no
       case reached an empty ladder above remaining levels.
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
     - A level lost by a spill is reported with the next record of the book
       when the overflow store had 64 or more free entries at the trigger.
     - Only a record whose slide starts with fewer than 64 free entries is
       parked. Otherwise the trigger's own record has already left, and
       events of the book already in flight behind it are applied, although
       the model treats them as events of a stale book (review finding A10).
   * - K15
     - A modify with both changes deeper than the window that wraps a
       quantity or finds the overflow store full does not drop the book's
       next event if that event starts two cycles later.
     - The second change's result returns in S+6, after the next event's
       ladder pass in S+3 has committed.
   * - K16
     - A slide started by an append pass always takes the move engine.
     - Only event passes carry the change checks of the fast path. An append
       changes the top only when the ladder was empty.
   * - K17
     - OVF_LEVEL's high water can exceed the model's.
     - The model takes the high water once per event, after the event's
       slide, as the Overflow Store section of the specification counts
       occupancy. The store counts every cycle, so a level that an event
       creates deeper than the window and its own slide then restores is
       counted. The ``errors`` test (seed 4) reads 0x0002_0000 where the
       model gives 0x0001_0000.
   * - K18
     - A held write drains only into the level store.
     - An entry whose key lies deeper than the new window after the slide
       waits for ever, and the level is then held only by the ladder. This
       needs a second add that moves the touch more than a window better
       before the first held write has drained, a few cycles. No test
       reaches it and no check asserts it.
   * - K19
     - ``sdw_sched.sv`` holds more than 600 lines of logic.
     - The event path, the overflow port, the level totals, the stale
       requests and the anchors are in one module. The slide engine, held
       writes and parked records are already split out.
   * - K20
     - The walk's window search starts strictly after the anchor key.
     - Find-next cannot search from a key before the window, so a level at
       exactly the anchor key would be missed. The touch of a quiet book lies
       in the guard band, at least 256 keys above the anchor, so that key
       holds no level.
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
     - Eight top-level tests fail: ``uc3_limit_move``, ``uc3_walk``,
       ``slide_corners``, ``slide_drain``, ``sliding_cases``, ``ovf_fill``,
       ``ovf_recovery`` and ``snapshot``.
     - They stay in the suite and are listed in ``dv/tb/known_failures``, so
       ``make test`` reports them without failing. In all of them every
       record equals the model except the stale flag of three ``ovf_fill``
       records. ``uc3_limit_move`` (seed 21) matched all 790 slides to their
       pulses, but 696 of the 740 slides that moved at most 4 levels took over
       24 cycles (at most 114), 6,207 records came later than 10 cycles (at
       most 93, 4,198 of them behind a slide of their own book) and
       ``s_axis_tready`` fell (K1). ``uc3_walk`` (seed 22) kept all 300,000
       records exact, but the block moved its anchors 8,036 times where the
       model slid 12,952 times (5,031 model slides never matched), so
       OVF_LEVEL ends at 80 where the model has 51. With more levels left in
       the overflow store, which refills do not search (K2), ladders stayed
       below 32 visible levels for long stretches, and records were up to 253
       cycles late. The cause of the missing anchor moves is not found yet.
       ``slide_corners``, ``slide_drain`` and
       ``sliding_cases`` fail on records of their own book held behind a
       slide and on held-off input (K1); one slide of 3 levels in
       ``slide_corners`` took 61 cycles. ``ovf_fill`` (seed 23) sees a level
       lost by a spill into a full store reported one record late, so the
       spilling event shows stale 0 and CNT_ERR[8] is one short (K14).
       ``ovf_recovery`` (seed 19) sees deletes leave 31 visible levels for up
       to 488 cycles while the side's next levels lie in the overflow store,
       which refills do not search (K2). ``snapshot`` (seed 16) ends every walk
       with the consumer's book equal to the model's, including walks through
       the 500-level drain, but events of a walked book wait up to 67 cycles
       and ``s_axis_tready`` fell 5 times (K3).
   * - K25
     - The FIFO unit test misses a write enable that ignores ``full``.
     - A mutant with ``!full`` removed from the write enable survived that
       test in a trial run of the mutant runner. The FIFO's users and bound
       checker were not part of that run.
