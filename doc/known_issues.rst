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
     - Anchor sliding is not built.
     - A key outside its side's 4,096-key window drops the event with
       ERR_WINDOW and makes the book stale, as the specification's Window
       section states. The guard band has no effect.
   * - K2
     - The overflow store is built and unit-tested but not connected.
     - It is used only by anchor sliding. ERR_OVF_FULL and OVF_LEVEL read 0.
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
       Of the 30 mutants in ``dv/mutants``, M12 (refill tail default) and
       M26 (find-next first-word default) survive and carry the two allowed
       waivers, as equivalent by the reasoning in the mutant table. Their
       eqy proofs (``make mutants-proofs``) are undecided. For M26 the valid,
       tag and count outputs are proved and the key and exhausted outputs
       are open, and the M12 proof has not reached its solver. M01 is killed
       only by the top-level ``errors`` test, and the ingress unit test needs
       per-event checks of the drop, stale and error fields. The
       ``make mutants`` run has not been timed on an idle machine (see the
       mutant table).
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
     - Anchor release can lag behind the side becoming empty.
     - When a side's last level lies below an empty ladder, the anchor is
       released only when the next refill finds nothing. An event of that
       side in the gap is checked against the old anchor and could be
       dropped with ERR_WINDOW where the model would accept it. No test has
       hit this case.
   * - K9
     - Order-table entries of events behind an ERR_WINDOW event.
     - Events of the same book already past the order table when the window
       check fails still write their table entries, while the model leaves
       them out. The book is stale, so this shows only as stash occupancy
       until the book is cleared.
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
       short-lived level during a slide) are not tested.
     - Their rules are in the specification. They need anchor sliding.
   * - K14
     - The scheduler holds no event buffer, so books never overtake one
       another.
     - In this design no event waits once started, so there is nothing to
       buffer. A buffer is needed once anchor sliding can hold an event's
       store part.
