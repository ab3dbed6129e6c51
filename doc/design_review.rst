=============
Design Review
=============

.. sectnum::

Findings
========

The architecture was reviewed before design work by working concrete cases
through it. A second review of the same plan followed. The table below lists
each fault that was shown with a failing case, its severity, the fix, and the
test or run that covers it. A covering test named here exists in the
repository. Where the feature is not built, the rule is in the specification
and the case is in the test plan.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An op lands in a leaf word that a slide is handing over, so an add at
       the old touch is written to a slot that now means a key 2,048 higher.
     - High
     - The new anchor is fixed when the slide starts. A slide with nothing
       to move switches the anchor before the next event of the book decides
       its store location. A slide that moves levels holds its book at
       ingress until the move ends, and a new best level better than the
       window waits in a held-write buffer until the anchor covers it.
     - ``slide_corners`` (case R1), ``levelpipe`` unit test
   * - R2
     - A slide toward worse prices restores a level and then clears the word
       it was restored into.
     - High
     - Clear the reused words first, then restore.
     - ``slide_corners`` (case R2), ``levelpipe`` unit test
   * - R3
     - Refills fall behind a drain at one event every 2 cycles and the ladder
       empties while levels remain.
     - High
     - Two reserve entries, find-next returning two keys from two leaf
       replicas, refills that fetch at most one level read per frame, and
       ladder-resident ops that write the store without reading it.
     - ``drain`` top-level test, refill time measured in every top-level
       test
   * - R4
     - A scrub write dropped for an event write still counts toward a pass,
       so an old epoch comes back after a wrap.
     - High
     - Every set write invalidates stale-epoch ways. A scrub write that
       meets an event write on its set is cancelled, and the set counts as
       scrubbed because the event write invalidated its old ways.
     - ``ordtab`` unit test, scrub-write race rounds and race rounds
       followed by an epoch wrap
   * - R5
     - A slide toward better prices delays later records of its book past 10
       cycles.
     - Medium
     - A slide with nothing to move holds no event. A slide that moves
       levels holds its own book at ingress, so later events of that book
       wait for it (known issue).
     - ``uc3_limit_move``, ``uc3_walk`` (known issue)
   * - R6
     - Refills and slide steps starve under strict event priority.
     - High
     - Events take the odd cycles and background work the even cycles, so
       nothing waits for a share. An event that touches a level below the
       horizon patches the refill in flight instead of cancelling it.
     - ``modify_stream`` top-level test
   * - R7
     - A refill issued before a clear appends a pre-clear level after it.
     - High
     - A clear cancels its book's refills in flight and queued.
     - ``clear_race``, ``errors`` and ``corners`` top-level tests
   * - R8
     - Scrubber bandwidth and the wait of a wrapping clear were not budgeted.
     - Medium
     - The scrubber takes the slots events leave, and a waiting clear gives
       it every slot.
     - ``ordtab`` unit test (pass times at full rate and idle), ``ingress``
       unit test (blocked clear holds the input)
   * - R9
     - Key arithmetic wraps near the 32-bit price limits.
     - Medium
     - 33-bit signed keys, anchors and differences.
     - ``ladder`` unit test (keys near both limits)
   * - R10
     - ASAP7 has no large 1R1W memory.
     - High
     - The 1R1W wrapper tiles the platform's register-file macros.
     - ``make synth`` of ``sdw_deep`` alone maps the tiles. The whole block
       has not completed synthesis (known issue).
   * - R11
     - One record per changed level overran the output and the latency.
     - High
     - One record of one or two beats per event, and a start wait of at most
       one cycle at the sustained rate.
     - ``uc1_mixed`` and ``burst`` top-level tests
   * - R12
     - Slides of both sides of one book, run one at a time with two-cycle
       overflow inserts, miss the 24-cycle budget.
     - High
     - Both sides of a book may slide at once. A slide with nothing to move
       switches at once. Slides that move levels run in four slide contexts
       with one overflow op per cycle between them (known issue K1).
     - ``slide_corners`` (both sides), ``uc3_limit_move`` (known issue)
   * - S1
     - A slide that spills 128 levels runs while deletes empty the ladder, so
       a record shows an empty side although levels remain.
     - High
     - A book is held at ingress while one of its sides has fewer than 4
       ladder levels and more levels in the level store than its ladder and
       overflow store hold, and its events waiting behind a slide are held
       the same way, so a drain cannot outrun the refill.
     - ``slide_drain``, checked through records (known issue), and the
       level pipeline unit test's drains after an anchor switch
   * - S2
     - A level created and emptied during a slide at a key better than the
       new window is released into a slot that now holds another level.
     - High
     - Held writes keep their full key and drain only into the window in
       force. A later store write of the key removes the held entry, and an
       entry whose level has emptied is dropped.
     - ``slide_corners`` (case S2), checked through records (known issue)
   * - S3
     - A window of 2,048 keys with the touch 256 to 511 keys inside it covers
       only 1,536 to 1,791 ticks behind the touch.
     - High
     - The window is 4,096 keys, so at least 3,584 ticks behind the touch are
       held.
     - ``corners`` top-level test (an order moved 3,000 ticks behind the
       touch)
   * - S4
     - 8,192 sets of four ways with two-choice placement cannot hold 32,768
       orders.
     - High
     - Two halves of 8,192 sets each.
     - ``fill`` top-level test, ``ordtab`` unit fill
   * - S5
     - An error found after a clear was accepted makes the recovered book
       stale, and an event that follows an error too closely still changes
       the book.
     - High
     - Stale requests carry the event's epoch and ingress ignores old ones.
       Each unit that raises an error keeps its own stale flag in book order.
     - ``errors`` top-level test (an error in each unit followed at once by
       the book's next event or clear)
   * - S6
     - A price-changing modify takes two issue slots, so its record is late
       and a modify stream starves refills.
     - High
     - A modify makes one ladder pass that removes and inserts together, and
       spreads its two store accesses over its 2-cycle frame.
     - ``modify_stream`` top-level test
   * - S7
     - A set write formed just before a clear lands after the scrubber has
       recorded the new pass's start epochs, so a way of the old epoch is
       written behind the pass and survives it.
     - High
     - The start epochs are taken one cycle after the previous pass
       completes, and scrub reads begin two cycles after that.
     - ``ordtab`` unit test, pass-start sweep (limited, see the known
       issues)

Review of Anchor Sliding
========================

The design for anchor sliding, the ingress hold buffer and the snapshot walk
changed the plan, so it was reviewed again before its RTL was written, by
working concrete cases through it. The table below lists each fault shown,
its fix and the test or run that covers it.

.. list-table:: Findings of the anchor-sliding review
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Holding a book at ingress costs start slots. With input at exactly
       one beat every 2 cycles a held beat is never caught up, so
       ``s_axis_tready`` falls, and later events of the book wait for the
       whole slide.
     - High
     - Partly fixed. Only a slide that moves levels holds its book, and only
       that book; a slide with nothing to move switches the anchor without
       holding anything. The rest is a known issue.
     - ``uc3_limit_move``, ``uc3_walk`` (known issue)
   * - A2
     - One move engine runs slides that move levels one book at a time, so a
       second book's slide ends past 24 cycles.
     - High
     - The move engine has four slide contexts, one side each, so slides of
       up to four sides overlap. The budget is still missed (known issue K1).
     - ``uc3_walk``, ``uc3_limit_move`` (known failures)
   * - A3
     - A slide that moves 4 levels takes about 24 cycles even on an idle
       block, and longer when other books use the store.
     - High
     - Not fixed. Measured and listed as a known issue.
     - ``levelpipe`` unit test, ``uc3_limit_move``
   * - A4
     - A held write of a new best level races a later direct write of the
       same key, leaving a level that no longer exists.
     - High
     - A later store write of the key removes the held entry, and an entry
       whose level has emptied is dropped. A word with a pending held write
       counts as occupied for the fast path.
     - ``levelpipe`` unit test, ``slide_corners``
   * - A5
     - A clear right behind a slide's trigger leaves pre-clear held writes
       or an old target anchor alive.
     - High
     - A clear drops its book's held writes and cancels its slides.
     - ``slide_corners`` (clear during a slide), ``sliding_cases``
   * - A6
     - The fast-path test for a slide toward worse prices misses the
       trigger's own overflow change, so a level stays in overflow inside
       the window.
     - Medium
     - Every change that may create a level, of the trigger and of the
       side's next event, must land in the same store under both anchors.
     - ``levelpipe`` unit test, ``slide_corners``
   * - A7
     - An overflow error found in S+6 arrives after the next event of the
       book has committed.
     - Medium
     - Locations are decided in S+3, so the first overflow change returns in
       S+5. The error of a modify's second change is decided in the store's
       stage 0 and flagged in S+5.
     - ``errors``, ``ovf_fill``, ``modify_wrap_next``, ``deep_modify_next``
   * - A8
     - The snapshot walk can see its book quiet while an event of the book
       is being started.
     - Medium
     - The walk no longer holds its book. A walk record is queued only once
       every event of the book that started before its read has queued its
       record, and it is dropped when an event record names its level.
     - ``snap`` unit test, ``snapshot``
   * - A9
     - Two anchor moves in one cycle give one CNT_SLIDE increment.
     - Low
     - Anchor moves reach the register block one per cycle.
     - ``drain``, ``modify_stream`` (CNT_SLIDE equals the model)
   * - A10
     - Records parked behind a spill that finds the overflow store full are
       reported as applied, where the model treats them as events of a stale
       book.
     - Medium
     - Not fixed. Known issue.
     - ``ovf_fill`` (known issue)
   * - A11
     - The walk's busy port was defined per book side in one place and per
       book in another.
     - Low
     - The port is per book.
     - ``make lint``

Review of Slide Contexts, Overflow Refills and the Free Walk
============================================================

The snapshot walk that holds no book, the four slide contexts with decided
targets, refills that continue into the overflow store, held writes moved to
the overflow store, and the two-bank level store were reviewed from the
specification and the microarchitecture document, with the RTL read only to
confirm cases. No finding was reproduced in simulation. The walk was reviewed
in full, the targets and the held-write buffer in full, and the port
arbitration among contexts, the refill's overflow search and the write-port
sharing of the banks only in part. The table below lists the findings.

.. list-table:: Findings on slide contexts, overflow refills and the free walk
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Held writes drain only while no context moves levels. During a long
       slide, adds about 1,500 ticks better than the touch in 9 other books
       each take a held entry, and the ninth finds the 8-entry buffer full.
       It is dropped without an error, so the level exists only in the
       ladder.
     - High
     - The buffer has 16 entries, entries of sides that are not moving keep
       draining, and every book is blocked at ingress while fewer than 6
       entries would be free. The checker ``held_write_never_lost`` asserts
       that no held write is dropped.
     - The checker in ``held_many`` and ``slide_many_sides`` (both known
       failures on latency and slide time) and in the level pipeline case of
       more than 8 books adding new best levels during a long spill
   * - B2
     - A held entry left deeper than the window is being moved to the
       overflow store when a modify makes its key the touch, and a fast worse
       slide passes because the side's overflow count does not yet show the
       insert. The store then holds a key inside the window.
     - High
     - A worse slide of the side takes no fast path from the cycle such an
       entry is chosen until its insert has landed.
     - No test reproduces the case
   * - B3
     - The slot for a slide decided after the engine took its side's target
       is shared by every side, so a second side's held-back slide overwrites
       the first. A decision in the cycle the context takes the target
       rewrites a target already taken.
     - Medium
     - Every side has its own held-back slide, and a context does not plan in
       the cycle its side is requested. The checker ``slide_never_lost``
       asserts that the guard band of every side's reference anchor holds
       its top.
     - Checker in every top-level and level pipeline test. No test reaches
       the held-back path or the same-cycle request.
   * - B4
     - A stream of price-changing modifies whose keys all fall in one bank
       keeps a refill whose unread levels lie in that bank waiting.
     - Medium
     - Partly fixed. A search now follows a context that is full while the
       ladder is short, so a stream that uses both banks no longer holds a
       refill off. A stream whose levels all lie in one bank still does
       (known issue K7).
     - Level pipeline case modify_bank (measured)
   * - B5
     - The known-issues list and the first two review tables still described
       one engine and a walk that holds its book.
     - Low
     - The documents were brought up to date.
     - Document review

Review of Events During a Slide
===============================

The change that lets events of a sliding book keep starting, with held and
deferred store parts and a larger park buffer, was reviewed from the
requirements, the plan and the microarchitecture document before its RTL was
written. Every case was worked by hand and none was simulated. The design was
then changed for the findings marked fixed. The table below lists the
findings.

.. list-table:: Findings on events during a slide
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A held entry of a level that also has a stored copy (a restore-range
       level) ends deeper than the window after a replaced plan or a second
       slide, and its insert duplicates the key in the overflow store, or
       its drop as emptied leaves the copy as a phantom.
     - High
     - A moving change whose level may have a copy in the overflow store is
       deferred as a delta instead of held, and held entries carry a flag for
       a stored copy.
     - No test reproduces the case
   * - C2
     - A side loses its last level while its slide waits or runs, the plan
       becomes void, and the restore-range level stays in the overflow store
       or in the level store as a phantom.
     - High
     - A side emptied during a slide keeps its anchor until the engine lets
       it go, and its book is blocked meanwhile. The first level created on
       it afterwards re-anchors it without counting a slide.
     - ``slide_dr1`` (a side that loses its last level while it slides),
       ``slide_refill``, which found that a side emptied while its deferred
       changes still drained lost its anchor too early
   * - C3
     - A held deep level is pushed out of the ladder, and a later change
       below the ladder reads the stale level from the store.
     - High
     - Every change looks up the held buffer in S+3 and takes the held level,
       and refills stop while a held entry lies behind the ladder. The checker
       ``held_level_never_bypassed`` asserts that no store write bypasses a
       waiting held write. Known issue K36.
     - ``held_drop`` (does not reach a failure), checker in every test
   * - C4
     - A clear right behind an event with a deferred change releases that
       event's parked record without its level values.
     - High
     - Not fixed. Known issue K31. The checker
       ``record_released_with_levels`` fires on the case.
     - ``clear_behind_defer`` (fails)
   * - C5
     - A quantity wrap or a full overflow store found when a deferred change
       is applied arrives after later events of the book were applied.
     - High
     - Not fixed. Known issue K32. The checker
       ``no_event_applied_behind_deferred_error`` fires on the case.
     - ``defer_errors`` (fails)
   * - C6
     - The sliding book's own events take overflow entries ahead of its
       spill, so the wrong level is lost and the wrong records carry the
       error.
     - High
     - While a spill could fill the overflow store, its book is blocked at
       ingress from the decision to the last insert.
     - ``ovf_fill``
   * - C7
     - One sliding book blocks every book through the global credits of the
       held, deferred and park buffers, and the in-order deferred queue
       makes other sides wait on a long slide.
     - Medium
     - Not fixed. Known issue K33.
     - None yet
   * - C8
     - A ladder-applied change that is deferred blocks its book, so later
       events lose the 10-cycle bound.
     - Medium
     - Only changes below the ladder park a record. Records still wait in
       the cases of known issue K1.
     - ``slide_dr5`` (known failure)
   * - C9
     - The reserve of a sliding side is not refilled while its events keep
       emptying ladder levels.
     - Medium
     - A sliding side refills from the keys that both its anchor and its plan
       keep in the window. Other levels still wait for the slide (K34).
     - ``slide_refill``, ``deep_refill``, ``slide_drain``, ``levelpipe``
       unit test
   * - C10
     - The specification still described the held book.
     - Low
     - Flow Control and Anchor Sliding were rewritten.
     - Document review
   * - C11
     - A slide lost in the shared held-back slot (review finding B3) now
       hangs its book through the deferred queue.
     - High
     - Every side has its own held-back slide (B3), and the checker
       ``slide_never_lost`` asserts that no decided slide is lost.
     - Every top-level and level pipeline test (checker)
   * - C12
     - The apply of a deferred change to a level that a full store already
       took back is not defined.
     - Low
     - Such a change is reported like a level lost by a spill.
     - ``defer_errors`` (fails on K32)

Review of Slides That Stop Their Book
=====================================

The findings C1 to C12 above concern the held writes, deferred changes,
parked records and placement against two anchors of the earlier slide path.
That machinery has been removed, so the known issues they name are closed.
Their tests stay in the suite and now run against the stop rule below.

The slide path was rebuilt so that a slide that moves levels stops its own
book after the order table. The book's events wait in a 32-event buffer in
``sdw_sched`` and apply after the slide, while other books keep passing at the
full input rate. The held-write buffer, the deferred changes, the parked
records and the ingress hold of the earlier reviews were removed. The plan was
reviewed before its RTL was written by working concrete cases through it and
by recomputing its budgets. The table below lists the findings and the test or
run that covers each one.

.. list-table:: Findings on slides that stop their book
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - At one beat every 2 cycles every start slot carries an input beat, so
       a beat of the sliding book held at ingress either pushes a later beat
       of another book past 10 cycles and drops ``s_axis_tready``, or never
       starts.
     - High
     - The book is stopped after the order table. Every event passes ingress
       and the order table in acceptance order, and the stopped book's
       events wait in the buffer and apply in cycles that new events leave.
     - ``stop_walk`` (limit moves and the guard-band walk over 16 books,
       paced, records of books that are not stopped checked against 10
       cycles), ``uc3_limit_move``, ``uc3_walk``
   * - SR2
     - A clear of a sliding book held at ingress frees its stash entries only
       after later adds of another book, which then find the stash full where
       the model finds room.
     - High
     - The order table sees every event in acceptance order (SR1).
     - ``stop_stash``
   * - SR3
     - A spill finds the overflow store full after ingress has already moved
       the book's epoch for a clear behind the trigger, so the cleared book
       goes stale.
     - Medium
     - Every stale or error request carries the epoch of its cause and
       ingress ignores a request of an old epoch. A waiting event checks its
       book's stale flag again when it applies.
     - ``stop_ovf_full`` (clear 1 to 3 slots behind a spill that loses
       levels)
   * - SR4
     - A fifth book triggers a slide while all four engine contexts are
       busy, and its started events have nowhere to wait.
     - Medium
     - The book is marked pending and stopped like a sliding book until a
       context takes it, with its events in the shared buffer.
     - ``stop_many_books`` (five 4-level slides triggered within 10 cycles,
       the fifth slide's time printed)
   * - SR5
     - A stream of price-changing modifies uses every read of a bank, so the
       engine waits past 24 cycles or events wait past 10 cycles.
     - High
     - One write per bank per cycle with engine writes first, a small event
       write buffer that later reads check, and a bounded wait for engine
       and refill reads. A mix that needs every read of a bank holds one
       event start.
     - ``stop_port_share`` (slide time against 24 cycles, held-off cycles
       counted), ``stop_bank_modify``. The event write buffer is not built
       (known issue K47)
   * - SR6
     - Two-beat records of other books fill the output, so replayed records
       find no free output cycle.
     - Medium
     - Replayed records use output cycles that direct records leave, as the
       snapshot walk does, and never delay another book's record.
     - ``stop_snapshot`` (walks under two-beat records and of a sliding
       book), every ``stop_`` test (records of books that are not stopped
       within 10 cycles)
   * - SR7
     - The worse-slide check searched all 256 overflow entries in the one
       cycle the decision has.
     - Medium
     - A registered lower bound of the best overflow key per side,
       precomputed guard-band bounds, changes in flight counted as moving
       levels, and no refill append that sets the top in the cycle before a
       pass of its book.
     - ``stop_fast`` (event 1 or 2 slots behind a slide that moves nothing),
       ``make synth`` (decision path slack of at least 250 ps, not yet run,
       known issue K4)
   * - SR8
     - Refills frozen during a slide leave level 32 short for 15 to 21
       cycles after three executes of the touch end in a worse slide.
     - Medium
     - A sliding side refills over the keys that both anchors keep in the
       window. Only a search that reaches a moving word or the overflow
       store waits for the slide.
     - ``stop_sweep`` (level-32 deficit printed against 8 cycles)
   * - SR9
     - The memory table of the plan still gave the sizes of the 2,048-key
       window.
     - Low
     - The table gives the 4,096-key level store and leaf bitmap.
     - Document review
