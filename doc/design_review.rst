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
     - The new anchor is fixed when the slide starts. Store parts in
       reassigned words are held and re-checked against the new anchor on
       release.
     - Not built (anchor sliding)
   * - R2
     - A slide toward worse prices restores a level and then clears the word
       it was restored into.
     - High
     - Clear the reused words first, then restore.
     - Not built (anchor sliding)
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
     - Every set write invalidates stale-epoch ways. A lost scrub write is
       retried before the pointer moves.
     - ``ordtab`` unit test, scrub-write race rounds and race rounds
       followed by an epoch wrap
   * - R5
     - A slide toward better prices delays later records of its book past 10
       cycles.
     - Medium
     - The ladder pass alone decides the record, and only store parts in
       reassigned words wait.
     - Not built (anchor sliding)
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
     - Not run (synthesis not built)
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
     - Up to four concurrent slides and one overflow insert per cycle.
     - Not built (anchor sliding)
   * - S1
     - A slide that spills 128 levels runs while deletes empty the ladder, so
       a record shows an empty side although levels remain.
     - High
     - Refills keep running during a slide, reading words not yet moved from
       their old place. A record whose ladder is empty while the side still
       has levels is held until a refill lands.
     - Not built (anchor sliding). Rule in the specification.
   * - S2
     - A level created and emptied during a slide at a key better than the
       new window is released into a slot that now holds another level.
     - High
     - Held store parts keep their full key. On release only keys inside the
       current window are written, and a held write whose level has emptied
       is cancelled.
     - Not built (anchor sliding). Rule in the specification.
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
