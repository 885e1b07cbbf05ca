# Colesberg-MBIST

Colesberg-MBIST is the in-system memory self-test and repair controller of one
hardware DEFLATE engine. It sits between the engine and its 24 SRAM macros
(16 two-port 2048x72 history macros, 4 single-port 1024x64 hash-head macros and
4 single-port 512x36 Huffman-table macros), runs March tests at the engine
clock of 480 MHz, tests the history macros transparently while the engine runs,
analyzes the fails for repair, and is reached from the service processor over
APB and from the chip's test-access network over an IEEE 1149.1 TAP.

```
   APB4           TAP (TCK)          fuse box       quiesce, live, ECC
    |                 |                  |                  |
+---v------+   +------v--------+   +-----v------+   +-------v---------+
| cmb_regs |<->| cmb_access    |   | cmb_repair |<->| cmb_sched       |--> fences, mce,
+---+------+   | TAP, SIBs,    |   | spare test,|   | windows, slices,|    job retry, irq
    |          | bridge (CDC)  |   | apply,     |   | ECC triggers    |    (cmb_fault)
    |          +---------------+   | retest     |   +--------+--------+
    +------------------------------+-----+------+            | runs
                                         | remap     cmb_march <------+
        cmb_transparent (sweep)          |           | ops  ^ records
                |                        |           |      |  cmb_bira
           +----v------------------------v-----------v------+--------+
 engine ==>| 16 x cmb_collar_2p (with cmb_tt_word),                   |==> macros
       <== | 8 x cmb_collar_1p: spare rows, column shift, compare,    |<==
           | records                                                 |
           +---------------------------------------------------------+
```

## Features

- Collars on all 24 macros with a zero-latency functional path, two spare
  rows and one spare IO column per macro, row remap and column shift,
  logical and physical test addressing, raw-bit compare with a compare mask,
  fail records, sticky fail flags and fail counts.
- March engine: 16-element program store for software runs, March C- as a
  constant table for automatic runs, up and down order, solid, checkerboard,
  row-stripe and column-stripe backgrounds, one to four ops per element, one
  op per cycle, address ranges, run-to-completion and stop-on-fail with a
  skip count, first-fail capture.
- Transparent tester: one word at a time on the idle read and write slots of
  the history macros (read, complement, check, restore), with the holding
  register serving engine reads, aborts on engine writes, sweep over the
  history macros and a targeted pass, counts and events.
- Redundancy analyzer: one lane per concurrently active macro with online
  must-repair and an eight-entry fail store, then allocation of the two spare
  rows and the spare column with per-cell spare defects, for every March run
  and every transparent pass that finds a fail. Pending repairs count as
  covering lines, so a fault seen again before its repair is applied is not
  booked twice.
- Repair manager: fuse load at reset with checks of every entry, pending
  repairs from the analyzer's proposals, spare tests in physical space,
  re-analysis when a spare is bad, apply and retest with March C-, at most
  one more round, entry origins, and restore of saved repairs by software
  before the release.
- Scheduler: POST in waves under a budget of concurrently active macros
  (taken from a strap at reset release) with the repairs carried out before
  `mem_ready_o`; after it, every destructive run inside a window of the
  four-phase quiesce handshake with time-out and late-acknowledge rules,
  software runs that drop the macros of live streams, a slicing timer over the
  tables and the streams, and per-macro ECC counters that trigger a
  transparent pass or a March at the next window. A software lock defers
  slices and ECC tests.
- Fault response: an unrepairable macro fences its stream (a table macro
  fences all streams), raises the sticky machine-check error and pulses the
  job retry of each newly fenced stream. Software can read, set and clear the
  fences, and every new unrepairable result fences again.
- IEEE 1149.1 TAP with IDCODE, BYPASS and an IJTAG-style SIB network (status,
  register access and diagnostic segments) behind a four-phase clock-crossing
  bridge, and an APB4 register file. The register header for software is
  `include/cmb_regs.h`. OpenOCD drives a chain of two controllers over
  remote_bitbang in the tests.

The ports and registers are specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, the test plan in `doc/verification.rst` and the review
of the plan in `doc/design_review.rst`.

## Running

```
make ci        # lint, elab, test, coverage, formal and mutants, as the CI runs them
make lint      # Verilator -Wall and slang on cmb_top and cmb_top_small
make test      # unit, top-level, JTAG and analyzer tests in both simulators
make elab      # synthesis front end: no latch, loop, undriven or multiply driven net
make coverage  # top-level tests in Verilator with line, branch and cover-point coverage
make formal    # SymbiYosys proofs
make mutants   # the mutation table
make synth     # full design at 480 MHz, ASAP7 slow corner (outside CI)
make netlist   # synthesized cmb_top_small: equivalence, the small top-level tests, reset from X (outside CI)
make model     # Murphi models of the transparent protocol (outside CI, needs rumur)
```

The CI entry point is `.ci/run`, which calls `make ci`. In CI the top-level
Verilator runs are made once, by `make coverage`, and the bridge liveness
proof, which takes about 14 minutes, is left to `make formal`. The tools
behind each step are bound in `tools/` (see `tools/README.rst`).

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| fault-free POST, 24 macros, budget 8, reset release to `mem_ready_o` | 56,000 cycles | 51,455 cycles | `make test` (`post_full`) |
| transparent pass over one history macro, 50% random idle slots on both ports | 32,768 cycles, no engine stall | 18,321 cycles, every engine access in its own cycle | `make test` (`tt_pass_time`, `tt_traffic`) |
| same, regular alternating idle slots | 32,768 cycles | 16,409 cycles | `make test` (`tt_pass_time`) |
| analyzer repairable verdict against the exhaustive solver, 2,000 random maps | 98% | 100% (2,000 of 2,000) | `make test` (bira maps) |
| worst setup slack at 480 MHz, ASAP7 slow corner, before layout | 0 ps or more | +20.3 ps (`clk_i`), +166.7 ps (port to port), no path failing | `make synth` |
| functional path through a collar, worst | 625 ps | 212 ps (history read data) | `make synth` |
| cells, registers | not set | 153,731 cells, 37,714 registers | `make synth` |
| line and branch coverage of the RTL by the top-level tests | 90% each | 97.8% of lines (2,709 of 2,770), 96.7% of branches (932 of 964) | `make coverage` |
| test plan cover points | all | 129 of 135 | `make coverage` |
| synthesized `cmb_top_small` netlist (25,873 cells) equal to its RTL | proved | proved in 24 s | `make netlist` |
| top-level test through a fault, its analysis and its repair on that netlist | passes | `netlist_repair` passes, as do `reset_small` and `tt_small` | `make netlist` |
| control outputs after a reset from X, that netlist | all known | all known in every cycle, fuse box silent and answered | `make netlist` |

## Known issues

Not run:

- Layout (`make pnr`) and the equivalence of the routed netlists. The
  design (154,000 cells) is above the size at which the layout is to be taken
  at reduced sizes or unit by unit, and no layout configuration is in `syn/`
  yet. The netlist checks of `make netlist` run on the synthesized netlist of
  `cmb_top_small` only.

Checks and limits:

- The bridge's liveness proof takes 14 minutes, over the five minutes aimed
  at for one proof, and runs in `make formal` but not in CI. The bridge
  proofs assume resets at least three clock edges long and eight quiet edges
  between them.
- Coverage is measured on the top-level tests only. The unit testbenches
  would add a build each and do not fit the CI time.
- Six cover points of the test plan are not hit by any test yet: the TAP
  refusals of a START while a run is active, of a program write, of a
  `REPAIR` write and of a transparent range write, a status capture within
  four cycles of the end of a failing run, and a defect in the column that
  carries no data seen by the transparent tester without a fail.
- No top-level test catches the transparent tester between its complement
  write and its restore at the moment a fence arrives on the macro it is
  sweeping (design review row R-23), or at the moment of a remap. The
  scheduler's window hold makes the remap case unreachable, and the fence
  case is covered by `fence_runtime` only for the other macro of the stream.
- Some outcomes of the specification have no top-level test yet: a START
  written in the cycle the quiesce handshake becomes free, a test of the
  tables and a slice of a stream due together, and the rotation of ECC
  triggers over several history macros. The scheduler's unit testbench
  covers them.
- When the repair flow's own run ends unrepairable, the fault response sees
  two unrepairable results two cycles apart (the analyzer's word and the
  flow's verdict). `mce_o` and the fence event are raised twice, which is
  visible only if software clears them in between.
