# Colesberg-MBIST

Colesberg-MBIST is the in-system memory self-test and repair controller of one
hardware DEFLATE engine. It sits between the engine and its 24 SRAM macros
(16 two-port 2048x72 history macros, 4 single-port 1024x64 hash-head macros and
4 single-port 512x36 Huffman-table macros), runs March tests at the engine
clock of 480 MHz, tests the history macros transparently while the engine runs,
analyzes the fails for repair, and is reached from the service processor over
APB and from the chip's test-access network over an IEEE 1149.1 TAP.

```
   APB4           TAP (TCK)          fuse box
    |                 |                  |
+---v------+   +------v--------+   +-----v------+
| cmb_regs |<->| cmb_access    |   | cmb_repair |
+---+------+   | TAP, SIBs,    |   +-----+------+
    |          | bridge (CDC)  |         | remap
+---v------+   +---------------+         |
|cmb_sched |--> cmb_march ---ops---+     |        cmb_transparent
+----------+        ^ records      |     |        (sweep control)
                    |  cmb_bira    |     |              |
           +--------+--------------v-----v--------------v---+
 engine ==>| 16 x cmb_collar_2p (with cmb_tt_word),         |==> macros
       <== | 8 x cmb_collar_1p: spare rows, column shift,   |<==
           | compare, records                               |
           +------------------------------------------------+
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
  and every transparent pass that finds a fail. Verdicts and proposed repairs
  are readable per macro.
- Fault response: an unrepairable macro fences its stream (a table macro
  fences all streams), raises the sticky machine-check error and pulses the
  job retry of each newly fenced stream. Software can read, set and clear the
  fences.
- Fuse load at reset into the repair registers, with checks of every entry.
- POST in waves under a budget of concurrently active macros, with the
  budget taken from a strap at reset release and every wave analyzed.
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
make ci        # lint, test, elab and mutants, as the CI runs them
make lint      # Verilator -Wall and slang on cmb_top and cmb_top_small
make test      # unit, top-level and analyzer tests in both simulators
make elab      # synthesis front end: no latch, loop, undriven or multiply driven net
make mutants   # the mutation table's rows of the enabled units
make synth     # full design at 480 MHz, ASAP7 slow corner (outside CI)
make formal    # proofs (outside CI)
make model     # Murphi models of the transparent protocol (outside CI, needs rumur)
```

The CI entry point is `.ci/run`, which calls `make ci`. The tools behind each
step are bound in `tools/` (see `tools/README.rst`). `make test` runs every
testbench in the simulator of record and in Verilator.

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| fault-free POST, 24 macros, budget 8, reset release to `mem_ready_o` | 56,000 cycles | 51,445 cycles | `make test` (`post_full`) |
| transparent pass over one history macro, 50% random idle slots on both ports | 32,768 cycles, no engine stall | 18,321 cycles, every engine access in its own cycle | `make test` (`tt_pass_time`, `tt_traffic`) |
| same, regular alternating idle slots | 32,768 cycles | 16,409 cycles | `make test` (`tt_pass_time`) |
| analyzer repairable verdict against the exhaustive solver, 2,000 random maps | 98% | 99.8% (1,995 of 2,000) | `make test` (bira maps) |
| worst setup slack at 480 MHz, ASAP7 slow corner, before layout | 0 ps or more | -15.3 ps (spare-row write enable of a hash-head collar, unbuffered); the layout estimate meets it with 0.6 ps | `make synth` |
| functional path through a collar, worst | 625 ps | 176 ps (history read data) | `make synth` |
| cells, registers | not set | 139,358 cells, 35,561 registers | `make synth` |

The five disagreements of the analyzer are maps that need a new column entry
at a spare row's recorded bad column where no fail lies. The allocation
procedure of the specification tries only columns with a residual fail.

## Known issues

Not yet built (ports present, outputs driven inactive):

- Repair manager beyond the fuse load: merge of in-field repairs, spare tests,
  applying a proposal at a job boundary, retest. `REPAIR` registers show fuse
  repairs only and POST reports failing macros without repairing them.
- Quiesce handshake (`qsc_req_o` held low), so software runs after
  `mem_ready_o` do not check for live streams.
- Slicing, ECC-triggered tests (`ecc_ce_i`, `ecc_ue_i` unused) and the
  software lock (`CTRL.LOCK` is stored but has no effect).
- The fault response acts on unrepairable verdicts only, because repairable
  verdicts are not yet applied.
- Line and branch coverage, layout (`make pnr`), equivalence of the routed
  netlist.

Checks and limits:

- `make synth` misses 480 MHz before layout by 15.3 ps on the spare-row write
  enables of the collars, a net that fans out to a whole row of flops and is
  left unbuffered in the report (the synthesis layout estimate meets it). Two
  rounds of pipelining (APB decode, START range check, analyzer allocation)
  closed the other paths; the best figure of an earlier run was +28.2 ps. The
  planned fix registers the spare-row write. The layout has not been run, and
  the design (139,000 cells) is above the size at which the layout is to be
  taken at reduced sizes or unit by unit.
- The bridge's liveness proof takes 14 minutes (`make formal`), over the five
  minutes aimed at for one proof. The bridge proofs assume resets at least
  three clock edges long and eight quiet edges between them.
- The analyzer disagrees with the exhaustive solver on 5 of 2,000 maps (see
  above), inside the 98% requirement.
- An engine-domain reset between the complement write and the restore of a
  transparent word leaves that word complemented (stated in the
  specification).
