# Sandalwood-OBB

Sandalwood-OBB is a market-by-order order-book builder in SystemVerilog. It
builds 16 futures books holding up to 32,768 live orders from one stream of
normalized exchange events, and publishes one record per event with the top of
book and the levels the event changed. It runs on one 400 MHz clock, starts
one event every 2 cycles, and keeps the best 34 levels of every book side in a
register ladder, every level of a sliding 4,096-tick window in SRAM, and
deeper levels in a shared overflow store.

```
             +-------------+   +------------+   +---------------------------+   +------------+
 s_axis ---->|   ingress   |-->|   ordtab   |-->|  sched / ladder / deep    |-->|   egress   |--> m_axis
 (256-bit    | sequence,   |   | 2 x 8,192  |   | one ladder pass a cycle,  |   | records,   |    (256-bit
  events)    | stale,      |   | sets x 4   |   | level store, find-next,   |   | snapshot   |     records)
             | epochs,     |   | + stash,   |   | refills, anchor slides,   |   | walk       |
             | hold buffer |   | scrubber   |   | wait buffer (32 events),  |   |            |
             |             |   |            |   | overflow store (256)      |   |            |
             +-------------+   +------------+   +---------------------------+   +------------+
 APB ------> regs (status, stale bits, sticky errors, counters, snapshot request, irq)
```

## Features

- AXI4-Stream input of one 256-bit event per beat (add, modify, delete,
  execute, book clear) and output of one- or two-beat event records and
  one-beat snapshot records.
- Per-book sequence check, stale marking on gaps and errors, and a book clear
  in one event by a per-book epoch.
- Order table of two single-port halves of 8,192 sets of four ways with
  two-choice placement, a 16-entry stash, write forwarding for back-to-back
  events, and a background scrubber that makes epochs safe to reuse.
- Register ladder of 32 published and 2 reserve levels per book side, with one
  compare-and-shift pass per cycle. A price-changing modify is one pass.
- Level store and two-level occupancy bitmap for a 4,096-key window per book
  side, with find-next returning up to four keys in 3 cycles and refills
  patched by the events that pass them.
- A 256-level overflow store shared by all books for levels deeper than their
  window. Anchors slide in 64-tick steps when the touch leaves the guard
  band. A slide with nothing to move switches the anchor in time for the
  book's next event. A slide that moves levels stops its own book after the
  order table: the book's later events wait in a 32-event buffer shared by
  all books and apply in order after the slide, while other books keep
  passing. One of four slide contexts reads the leaving leaf words directly
  and spills their levels to the overflow store, or restores the arriving
  levels from it. Stopped events replay only in pass slots that started
  events leave (see the known issues, K1).
- Refill contexts of field-wise registers, with every refill read's wait
  bounded by holding one event start.
- Snapshot walk of one book through APB, read in the cycles that events leave
  without holding any book, with its records in the same stream as the book's
  event records.
- APB4 registers with sticky errors, counters, overflow and stash levels, an
  interrupt, and a C register header in `sw/sdw_regs.h`.

The block's behaviour at its ports is specified in `doc/interface.rst`, the
internal pipeline in `doc/microarchitecture.rst`, the review findings in
`doc/design_review.rst`, the tests in `doc/test_plan.rst`, and what is not
built, not met or weak in `doc/known_issues.rst`.

## Running

The tools are Verilator 5.052, slang, Yosys with its slang front end, gcc,
ccache and Python 3. The test command is:

```
make -k lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on the shipped design, `make test`
runs every unit test and the top-level tests and ends with
`test: N passed, N failed`, and `make elab` reads the whole design into Yosys
and fails on any latch, combinational loop or undriven net. `make mutants`
applies each of the 30 one-line faults of `dv/mutants/table.csv` to a copy of
the design and runs the check its row names, and it fails when a row that is
not waived survives or ends in an error. `.ci/run` installs what is missing
and runs the same command.

## Measured results

The figures below come from `make test` (top-level tests in `dv/tb`, unit
tests in `dv/unit`) on fixed seeds. Every record of every top-level test is
compared bit for bit with the C reference model. Eighteen top-level tests fail
and are reported as known failures (`dv/tb/known_failures`, listed in
`doc/known_issues.rst`). Thirteen of them fail on latency, slide time, refill
time, held-off input or the OVF_LEVEL high water with every record exact. Five
come from the tests of store hazards during a slide: `clear_behind_defer` and
`defer_errors` stop on a checker at known data faults (K31 and K32),
`double_loss` has 79 record mismatches (K14), and `held_drop` and
`slide_refill` fail on slide and refill time. Their figures are marked below.

| Result                                                        | Target            | Measured                                  |
|---------------------------------------------------------------|-------------------|-------------------------------------------|
| Events in the mixed 16-book test                              | 1,000,000         | 1,000,000, all records exact              |
| Accept-to-record latency, input at one per 2 cycles           | at most 10 cycles | 9 cycles                                  |
| Latency of a back-to-back input burst                         | at most 10 cycles | 10 cycles                                 |
| Offered beats held off at one event per 2 cycles, mixed test  | none              | none                                      |
| Level 32 shown again after a delete or execute, passing tests | at most 8 cycles  | no visible deficit (`drain`)              |
| Level 32 shown again after a price-changing modify            | none stated       | no visible deficit in 19,951 modifies (`modify_stream`) |
| Modify stream, one per 2 cycles, latency                      | at most 10 cycles | 8 cycles                                  |
| Orders placed without a stash overflow                        | 32,768            | 32,768                                    |
| Scrubber pass at full event rate                              | none stated       | 25,320 to 54,444 cycles (`ordtab` unit)   |
| Slides of at most 4 levels, trigger accept to anchor switch   | at most 24 cycles | up to 59 cycles, 403 of 740 over (`uc3_limit_move`, failing) |
| Latency of events that slide no anchor, limit-move test       | at most 10 cycles | up to 61 cycles, 2,078 of 60,000 over (`uc3_limit_move`, failing) |
| Events of a book behind its own 4-level spill (review case R5) | at most 10 cycles | 8 cycles (`slide_dr5`, failing on slide time) |
| Guard-band walk, 300,000 events                               | all records exact | all 12,952 anchor moves as the model; slides up to 59 cycles, records up to 39 cycles (`uc3_walk`, failing) |
| New best levels of 12 books during a 120-level spill          | none lost         | none lost, all snapshots exact (`held_many`, failing on latency) |
| Refill from the overflow store after a delete or execute      | at most 8 cycles  | up to 341 cycles (`deep_refill`, failing) |
| Level 32 shown again after a delete or execute of a sliding side | at most 8 cycles | up to 16 cycles, 403 of 45,527 (`slide_flow_rate`, failing) |
| Snapshot walks ending with the consumer's book exact          | all               | every walk, after each phase and through the 500-level drain, with latency at most 10 cycles (`snapshot`) |

Unit synthesis at the ASAP7 slow corner (`make synth TOP=...`) gives +1,068.4
ps from flop to flop for the full-size ladder and +832.3 ps for the deep store,
with no flop-to-flop endpoint of either under 250 ps. `make synth` of the
whole block synthesizes the units one at a time and times the joined netlist.
Seven units and the top were synthesized that way, but the scheduler's
technology mapping did not finish, so no whole-block figure exists yet.
Layout, coverage and formal proofs are not built. `make mutants` kills or
waives every row of the mutant table, with two rows waived as equivalent by
argument and their proofs undecided (see `doc/known_issues.rst`, K4 and K5).
