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

`make lint` runs Verilator `-Wall` and slang on the shipped design, at full size
and at the reduced size that the define `SDW_REDUCED` selects, `make test`
runs every unit test and the top-level tests and ends with `test: N passed, N
failed`, and `make elab` reads the whole design into Yosys and fails on any
latch, combinational loop or undriven net. `make mutants` applies each of the
30 one-line faults of `dv/mutants/table.csv` to a copy of the design and runs
the check its row names, and it fails when a row that is not waived survives or
ends in an error. `.ci/run` installs what is missing and runs the same command.
In a clean clone with an empty HOME on an 8-core machine that was also
running a layout on 4 cores it took 27 minutes, of which `make test` took 17
and `make mutants` 9.

`make synth`, then `make pnr`, and `make gate` run outside the test command.
They need the OpenROAD flow scripts in `FLOW_HOME` with their ASAP7 platform,
and `make gate` also needs Icarus Verilog. `JOBS` sets the threads of each
flow and `PNR_CORES` those of each layout. The detailed router of one
reduced-size unit needs up to about 17 GB (`syn/README.rst`, section 6).

## Measured results

The figures below come from `make test` (top-level tests in `dv/tb`, unit
tests in `dv/unit`) on fixed seeds. Every record of every top-level test is
compared bit for bit with the C reference model, and every record of every
top-level test equals it. Twenty-three top-level tests fail on figures and are
reported as known failures (`dv/tb/known_failures`, listed in
`doc/known_issues.rst`). Such a test counts as known only while it has no
record mismatch, no other failed check and no checker stop. The main open
item is that events stopped by their own book's slide replay only in pass
slots that other events leave, so they miss the 10-cycle target, and at the
full input rate their backlog holds the input off and delays other books
(K1).

| Result                                                        | Target            | Measured                                  |
|---------------------------------------------------------------|-------------------|-------------------------------------------|
| Events in the mixed 16-book test                              | 1,000,000         | 1,000,000, all records exact (`uc1_mixed`) |
| Accept-to-record latency, input at one per 2 cycles           | at most 10 cycles | 9 cycles (`uc1_mixed`)                    |
| Latency of a back-to-back input burst                         | at most 10 cycles | 10 cycles (`burst`)                       |
| Latency behind a modify whose two levels lie past the window  | at most 10 cycles | 10 cycles, with and without an error (`deep_modify_next`, `modify_wrap_next`) |
| Offered beats held off at one event per 2 cycles, mixed test  | none              | none (`uc1_mixed`)                        |
| Level 32 shown again after a delete or execute                | at most 8 cycles  | no visible deficit (`drain`)              |
| Level 32 shown again after a price-changing modify            | at most 8 cycles  | 2,936 of 19,951 modifies left a deficit, each of 1 cycle (`modify_stream`) |
| Level 32 after one-bank modify rounds on 16 books             | at most 8 cycles  | up to 13 cycles, records within 8 cycles, no beat held off (`bank_modify_rounds`, failing, K7) |
| Orders placed without a stash overflow                        | 32,768            | 32,768 (`fill`)                           |
| 4-level spill and restore, trigger accept to slide end        | at most 24 cycles | 20 cycles (`stop_spill_restore`, `slide_dr5`, `move` unit test) |
| Slides of at most 4 levels in the limit move, trigger not stopped | at most 24 cycles | 18 cycles (`uc3_limit_move`, failing on K1) |
| Slides of at most 4 levels in the walk, trigger not stopped   | at most 24 cycles | 29 of 4,980 over 24, up to 98 cycles (`uc3_walk`, failing) |
| Slides sharing the engine's ports with other slides           | at most 24 cycles | up to 47 cycles (`held_many`, failing)    |
| Events behind a slide of their own book that moves levels     | at most 10 cycles | up to 311 cycles in `uc3_limit_move`, 1,111 in `uc3_walk`, 7,234 in `defer_better` (missed, K1) |
| Records of books not stopped, limit move and walk             | at most 10 cycles | up to 35 and 92 cycles (`uc3_limit_move`, `uc3_walk`, failing) |
| Beats held off, limit move and walk                           | none              | 15,161 and 19,859 cycles (failing, K1)    |
| Refill from the overflow store after a delete or execute      | at most 8 cycles  | up to 207 cycles (`deep_refill`, failing, K2) |
| Wait of a refill read or overflow search                      | bounded           | at most 15 cycles, asserted in every test |
| Snapshot walks ending with the consumer's book exact          | all               | every walk, after each phase and through the 500-level drain (`snapshot`, `stop_snapshot`) |

`make synth` synthesizes each unit alone and times the joined netlist at the
ASAP7 slow corner. The result for the current design is given in the table
below.

| Result                              | Target      | Measured                                   |
|-------------------------------------|-------------|--------------------------------------------|
| Cells, flops, RAM macros            | none stated | 1,794,346, 182,093, 1,176                  |
| Area                                | none stated | 911,661 um²                                |
| Worst setup slack, flop to flop     | 0 ps or more | -2,373.7 ps, level store result into the refill contexts (K4) |
| Worst setup slack, into a RAM macro | 0 ps or more | -16,631.8 ps, refill context key to a level store read address (K4) |
| Worst setup slack, inputs and outputs | 0 ps or more | +896.5 ps and +833.9 ps                  |

These figures are from the RTL of commit 2701b07 (K4). Paths that end on RAM
macro pins are listed apart by `syn/report.sh`, because synthesis does not
buffer them.

`make pnr` lays out each of the eight units below `sdw_top` alone with the
stock OpenROAD flow, from one config and the block's SDC. `sdw_regs` and
`sdw_ingress` are laid out at full size, and the six units past 40,000
cells at the reduced size of `SDW_REDUCED` (2 books, 8 visible ladder levels,
1,024 window keys, 512 order-table sets per half, 4 stash and 32 overflow
entries). A unit passes with every net routed, no router violation and no
negative setup or hold slack at the WC and BC corners. `make pnr` fails
until every unit passes (K60). `syn/README.rst`, section 6, gives the
method and every figure.

The table below gives the last `make pnr` result of each unit. The target of
every row is every net routed, no router violation, and no negative setup or
hold slack at the WC and BC corners.

| Unit, size, cells                  | Measured                                                        |
|------------------------------------|-----------------------------------------------------------------|
| `sdw_regs`, full, 6,008            | passes: setup +11.0 ps WC, +281.1 ps BC; hold +13.2 ps WC, +40.2 ps BC |
| `sdw_ingress`, full, 22,260        | passes: setup +50.0 ps WC, +292.6 ps BC; hold +47.1 ps WC, +37.6 ps BC |
| `sdw_ovf`, reduced, 47,299         | passes: setup +307.6 ps WC, +990.0 ps BC; hold +50.7 ps WC, +41.1 ps BC |
| `sdw_ladder`, reduced, 62,542      | fails: routed, no router violation, setup -9.8 ps WC (K60)      |
| `sdw_egress`, reduced, 50,930      | not routed; setup +3.9 ps WC after global route (K60)           |
| `sdw_ordtab`, reduced, 41,507      | fails: setup -557.2 ps, hold -759.9 ps WC after clock tree (K60) |
| `sdw_deep`, reduced, 51,839        | fails: setup -304.0 ps WC after clock tree (K60)                |
| `sdw_sched`, reduced, 355,410      | not laid out; -2,428.0 ps WC in synthesis (K4, K60)             |

`make gate` simulates the joined netlists of `make synth`, from unknown state
through reset in Icarus and in the top-level test `reset` in Verilator
(`syn/README.rst`, section 5). It has not passed on the whole block (K59). Coverage and formal proofs are not built.
`make mutants` kills or waives every row of the mutant table, with M12 and
M26 waived as equivalent by argument and their proofs undecided (K5).
