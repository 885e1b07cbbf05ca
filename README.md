# Colesberg-MBIST

Release 1.1: the memory BIST of release 1.0 and its first companion, the
logic BIST controller of the same engine. The second companion, the
test-access and repair-data hub of a chiplet, is in the repository and runs
in CI, and is not yet released (see its known issues).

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
  job retry of each newly fenced stream. Each unrepairable result of a run,
  a pass or a repair gives one fence event and one machine-check raise.
  Software can read, set and clear the fences, and every new unrepairable
  result fences again.
- IEEE 1149.1 TAP with IDCODE, BYPASS and an IJTAG-style SIB network (status,
  register access and diagnostic segments) behind a four-phase clock-crossing
  bridge, and an APB4 register file. The register header for software is
  `include/cmb_regs.h`. OpenOCD drives a chain of two controllers over
  remote_bitbang in the tests.

The ports and registers are specified in `doc/interface.rst`, the design in
`doc/architecture.rst`, the test plan in `doc/verification.rst` and the review
of the plan in `doc/design_review.rst`.

## Logic BIST controller

`cmb_lbist_top` runs pseudo-random scan tests on the logic of the same
DEFLATE engine, one segment at a time: at power-on before the engine takes
its first job, and in the field one short slice at a time between jobs. It is
a block of its own, with its own file list (`rtl/cmb_lbist_top.f`), register
header (`include/cmb_lbist_regs.h`) and documents, and it needs nothing of the
memory BIST beyond the library units it reuses (TAP controller, clock-crossing
bridge, synchronizer and quiesce handshake unit).

```
     APB4       TAP (TCK)      test-data ROM       quiesce, live       errors
      |             |                |                   |                ^
+-----v------+ +----v-------+  +-----v------+     +------v-------+   +----+------+
| u_regs     |<| u_access   |  | u_ctrl     |<----| u_sched      |-->| lbist_err,|
| registers, | | TAP, SIBs, |  | fetch,     |     | POST, slices,|   | eng_fence,|
| records    | | bridge     |  | isolate,   |     | quiesce,     |   | irq       |
+-----^------+ +------------+  | release    |     | rotation     |   +-----------+
      |                        +--+-------+-+     +--------------+
      | dump head                 | cmd   | seg_test/xb/iso/rst
+-----+-----+  +---------------+  |  +----v-----+
| u_dump    |<-| u_misr        |<-+->| u_seq    |--> seg_se, seg_clk_en
| 4 slices  |  | select, mask, |     | gaps,    |
+-----------+  | fold, MISR,   |     | strobes, |      +---------+
               | compare       |     | captures |----->| u_prpg  |--> scan_in_o
               +-------^-------+     +----------+ step | LFSR,   |
                       |                               | phase   |
               scan_out_i[seg][chain]                  | shifter |
                                                       +---------+
```

- Four segments of 32 scan chains in the default configuration, longest
  chains of 896, 768, 1,024 and 544 cells given in the configuration, so
  every test shifts exactly the segment's length. At most one segment is
  under test.
- 32-bit PRPG (x^32+x^22+x^2+x+1) stepped once per strobe, with a phase
  shifter of at most 19 taps a chain that gives chain `c` the sequence of
  chain 0 `c*2^26` steps later, registered into `scan_in_o`. The taps are a
  constant table made by `rtl/cmb_lbist_taps.py`.
- Chain mask before compaction, fold of more chains than MISR inputs, and a
  32-bit MISR (CRC-32 polynomial, 32 to 64 bits by configuration) with a
  registered signature compare.
- Shift at `clk_i` divided by 1, 2, 4 or 8, scan-enable gaps of 1 to 7
  cycles, one capture pulse (stuck-at) or two at speed (launch-off-capture).
  A pattern takes exactly `L*D+2G+C` cycles.
- Isolate, test, reset and release sequence per segment: the segment is
  never released with test state in its cells, and a segment held in reset
  at POST is released inside its test after its clocks are gated.
- Entries (seed, pattern count, mode, divider, gap, mask, signature) from a
  test-data ROM, pipelined six words an entry, or from entry registers.
  Illegal or unreadable entries and empty lists give NOT_RUN.
- POST over every segment under the `lbist_post_en_i` strap with the next
  entry fetched while a test runs, then `logic_ready_o`. Slices after POST
  inside windows of the memory BIST's four-phase quiesce handshake, in
  rotation over enabled segments, skipping segments that hold a continued
  job's state, with deferral counting.
- Outcomes PASS, FAIL, NOT_RUN, ABORTED and DEFERRED. A run-status register
  cleared at each start, per-segment records written only by executed tests,
  sticky `lbist_err_o` and `eng_fence_o` raised again by every FAIL or
  NOT_RUN, events and `irq_o`. Software aborts at every step.
- Dump runs into a four-entry FIFO read without popping, with slice
  indices, and a stall that never drops a slice.
- APB4 register file with one wait state and TAP with its own IDCODE
  (32'h1CB1_0001) and instruction code, a two-SIB network and the memory
  BIST's bridge.

The ports and registers are specified in `doc/lbist_interface.rst`, the
design in `doc/lbist_architecture.rst`, the phase-shifter table in
`doc/lbist_taps.rst`, the test plan in `doc/lbist_verification.rst`, and the
review rows LR-01 to LR-16 in `doc/design_review.rst`.

## Test-access and repair-data hub

`cmb_hub_top` is placed once in each chiplet. It is the chiplet's node in the
package's JTAG tree, linking the TAPs of the engines' memory BIST and logic
BIST controllers and the host TAPs of child hubs into the scan path, and it
keeps the chiplet's repair data: it reads the fuse array at power-on, holds
the repair word of every engine macro in a repair store, answers the engines'
fuse ports from it, collects the repairs made in the field and appends them to
the fuse array on command. It is a block of its own, with its own file list
(`rtl/cmb_hub_top.f`), register header (`include/cmb_hub_regs.h`) and
documents, and it reuses the TAP controller, the clock-crossing bridge and the
synchronizer of the memory BIST.

```
  host TAP (pins or parent hub)        APB4                         fuse array
      |                                  |                              |
+-----v-----------+  bridge  +-----------v---------+  commands  +-------v--------+
| u_access        |<-------->| u_regs              |<---------->| u_fuse         |
| TAP, HUBNET DR  |          | registers, window,  |            | load, append,  |
| (LINK, SIBs)    |          | events, pass-through|            | verify, void   |
+-----+-----------+          +-----+---------+-----+            +-------+--------+
      | host state, LINK           |         |                          |
+-----v-----------+          +-----v-----+ +-v-----------+   +----------v---------+
| u_link          |          | u_apb     | | u_collect   |-->| u_store            |
| park, link at   |          | engine    |<| STATUS,     |   | 1-port RAM, parity,|
| RTI, port TRST, |          | bus master| | REPAIRn,    |   | DIRTY, HELD,       |
| bypass chain    |          +-----+-----+ | ORIGINn     |   | arbiter            |
+-----+-----------+                |       +-------------+   +----------+---------+
      | TMS/TDI/TDO/TRST per port  | psel per engine                    |
      v                            v                          +---------v---------+
 MBIST TAPs, LBIST TAPs,    engines' memory BIST APB slaves   | u_serve           |--> engines'
 child hubs                                                   | round robin       |    fuse ports
                                                              +-------------------+
```

- Eight engines and three child hubs in the default configuration (19 link
  ports), two engines, one child and 16 fuse words in the small one.
- Link network: every port parked (TMS low, in Run-Test/Idle) or linked
  (following the host TAP). Links written through the HUBNET register take
  effect at a falling edge of TCK in Run-Test/Idle. Host Test-Logic-Reset
  parks every port and holds every port TRST low. Power good of each port
  passes a reset-style synchronizer that a low level clears at once, so a
  power loss with TCK stopped parks the port and sets LINK_LOST. The scan path
  is the hub's own register, then the linked ports in ascending index, through
  bypass multiplexers with no added flop.
- Host TAP with IDCODE 32'h1CB2_0001 and the HUBNET instruction: the LINK
  register, a status segment and a register-access segment through the
  bridge.
- Fuse records of two words (header with marker, VOID bit, engine, macro and
  CRC-8, then the repair word). The load reads the whole array, takes later
  records over earlier ones, counts bad pairs and puts the next free pair
  after the last pair that is not blank. PROGRAM appends a record for each
  DIRTY store word: pre-read, repair word and header body, read-back, marker
  last, VOID and one retry on any failed read-back, PROG_FAIL, FUSE_FULL,
  ABORT at a record boundary.
- Repair store of 192 words with parity in one single-port RAM (the
  `fakeram7_256x34` macro in layout), DIRTY and HELD flags, one arbiter.
- Fuse server: eight fuse ports in the memory BIST's protocol, round robin,
  answers dropped across an engine reset, parity errors answered with
  `fuse_err`.
- Engine bus master and collector: pass-through windows at `0x1000*(e+1)`,
  turns with the collector, no transfer to or wait on an engine in reset.
  COLLECT with an engine mask and a periodic collect read STATUS, REPAIRn and
  ORIGINn, leave PENDING, HELD and fuse-only words alone, and keep the
  UNREPAIRABLE bits.
- APB4 register file with commands, refusals, events, `irq_o`, sticky
  `hub_err_o` and the store window, whose writes set DIRTY only when they
  change the word.

The ports and registers are specified in `doc/hub_interface.rst`, the design
in `doc/hub_architecture.rst`, the test plan in `doc/hub_verification.rst` and
the review rows HR-01 to HR-18 in `doc/design_review.rst`.

## Running

```
make ci        # lint, elab, test, coverage, formal and mutants, as the CI runs them
make lint      # Verilator -Wall and slang on cmb_top, cmb_top_small, cmb_collar_hist, cmb_lbist_top, cmb_hub_top and cmb_hub_top_small
make test      # unit, top-level, JTAG, OpenOCD and analyzer tests of the three blocks in both simulators
make elab      # synthesis front end: no latch, loop, undriven or multiply driven net
make coverage  # top-level tests of each block in Verilator; fails under 90% of lines or branches or on a missed cover point
make formal    # SymbiYosys proofs of the three blocks
make mutants   # the mutation table
make synth     # cmb_top, cmb_lbist_top and cmb_hub_top at 480 MHz, ASAP7 slow corner; fails on a negative slack (outside CI)
make pnr       # layout of cmb_top_small, cmb_collar_hist, cmb_lbist_top and cmb_hub_top, then routed-netlist equivalence (outside CI)
make netlist   # synthesized cmb_top_small, cmb_lbist_top and cmb_hub_top: equivalence, top-level tests, reset from X (outside CI)
make model     # Murphi models of the transparent protocol (outside CI, needs rumur)
```

The CI entry point is `.ci/run`, which calls `make ci`. The six steps run in
four lanes side by side, the top-level Verilator runs are made once, by
`make coverage`, and the runner prints each step's wall time at the end. The
tools behind each step are bound in `tools/` (see `tools/README.rst`).

The full memory BIST (about 153,000 cells) is past the 40,000 cells above
which the layout is taken at reduced sizes or unit by unit. `make pnr`
therefore lays out three designs from one configuration and one SDC
(`syn/config.mk`, `syn/cmb.sdc`), chosen by the make variable `DESIGNS`:
`cmb_top_small`, the whole memory BIST at the small configuration,
`cmb_collar_hist`, one full-size history collar, which carries the engine's
functional paths at 480 MHz and is placed sixteen times in the block, and
`cmb_lbist_top`, the whole logic BIST at its default configuration, and
`cmb_hub_top`, the whole hub at its default configuration with its store on
the `fakeram7_256x34` macro. Each routed netlist is then proved equal to its
RTL.

## Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| fault-free POST, 24 macros, budget 8, reset release to `mem_ready_o` | 56,000 cycles | 51,455 cycles | `make test` (`post_full`) |
| transparent pass over one history macro, 50% random idle slots on both ports | 32,768 cycles, no engine stall | 18,321 cycles, every engine access in its own cycle | `make test` (`tt_pass_time`, `tt_traffic`) |
| same, regular alternating idle slots | 32,768 cycles | 16,409 cycles | `make test` (`tt_pass_time`) |
| analyzer repairable verdict against the exhaustive solver, 2,000 random maps | 98% | 100% (2,000 of 2,000) | `make test` (bira maps) |
| worst setup slack at 480 MHz, ASAP7 slow corner, before layout | 0 ps or more | +163.2 ps (`clk_i`), +70.4 ps (port to port), no path failing | `make synth` |
| paths between `tck_i` and `clk_i`, bounded at one `clk_i` period, before layout | 0 ps or more | +1,892.0 ps (48 endpoints from `tck_i`), +1,785.9 ps (354 endpoints from `clk_i`) | `make synth` |
| functional path through a collar, worst, before layout | 625 ps | 554.5 ps (history write enable) | `make synth` |
| cells, registers | not set | 152,144 cells, 37,695 registers | `make synth` |
| layout, `cmb_top_small`, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | setup +399.2 ps (slow) and +512.8 ps (fast), hold +51.6 ps and +21.9 ps, no unrouted net, no DRC violation, 29,344 cells, paths between `tck_i` and `clk_i` +1,841.1 ps (slow) and +1,968.9 ps (fast) | `make pnr` |
| layout, `cmb_collar_hist`, slow and fast corners | as above | setup +294.9 ps (slow) and +475.3 ps (fast), hold +29.4 ps and +21.0 ps, no unrouted net, no DRC violation, 6,387 cells (from the layout before the last changes, which do not reach this design, so it was not laid out again) | `make pnr` |
| functional path through the laid-out collar, worst, slow corner | 625 ps | 309 ps (port-to-port slack +315.9 ps), from the same earlier layout | `make pnr` |
| routed netlists equal to their RTL | proved | both proved, `cmb_top_small` in 11 s and `cmb_collar_hist` in 2 s (earlier layout) | `make pnr` |
| synthesized `cmb_top_small` netlist equal to its RTL | proved | proved in 7 s (25,712 cells) | `make netlist` |
| top-level test through a fault, its analysis and its repair on that netlist | passes | `netlist_repair` passes, as do `reset_small` and `tt_small` | `make netlist` |
| control outputs after a reset from X, that netlist | all known | all known in every cycle, with the fuse box silent and answered | `make netlist` |
| line and branch coverage of the RTL by the top-level tests | 90% each | 98.3% of lines (2,773 of 2,820), 97.0% of branches (962 of 992) | `make coverage` |
| test plan cover points | all | 140 of 140 | `make coverage` |
| mutation rows of the memory BIST | each killed or proved equivalent, at most two waived | 38 rows (four of them restored on the lines that now do the jobs of rows whose lines changed): 35 killed, 2 proved equivalent (one on its unit, one by a formal proof in the bridge harness), 1 waived (see known issues) | `make mutants` |
| CI run on 8 cores (`.ci/run`), all three blocks, clean clone with an empty HOME | aim of half an hour | 27 min 58 s, all steps passing (test 1,500 s, coverage 1,678 s, formal 1,485 s on three jobs, mutants 414 s for the whole table of 98 rows, side by side; 590 passed, 0 failed) | `.ci/run` |

### Logic BIST

| figure | requirement | measured | make target |
|---|---|---|---|
| pattern period, every divider and both capture modes | exactly `L*D+2G+C` cycles | exact in all 16 measured combinations | `make test` (`lbist_period`) |
| fixed cost of one test beyond its patterns, in POST, slices and software runs, ROM answering within four cycles | at most `L*D+2G+64` cycles | every measured test within it, at least 29 cycles to spare (default POST, segment 0: 933 of 962) | `make test` (`lbist_fixed_cost`, `lbist_fixed_cost_short`, `lbist_mixed_slices`, `lbist_post_full`) |
| signatures and verdicts against the reference model, 200 random cases with and without one injected fault | every case agrees | 200 of 200 (120 small, 80 mixed configuration) | `make test` (`lbist_random`, `lbist_random_mixed`) |
| MISR width | at least 32 bits | 32 bits | configuration |
| worst setup slack at 480 MHz, ASAP7 slow corner, before layout | 0 ps or more | +225.7 ps (`clk_i`), paths between `tck_i` and `clk_i` +1,900.1 ps and +1,868.1 ps, 7,676 cells, 1,919 registers | `make synth` |
| layout of `cmb_lbist_top`, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | setup +368.2 ps (slow) and +488.3 ps (fast), hold +37.9 ps and +25.9 ps, no unrouted net, no DRC violation, 8,953 cells, paths between `tck_i` and `clk_i` +1,884.1 ps (slow) and +1,988.0 ps (fast) | `make pnr` |
| routed netlist equal to its RTL | proved | proved in 5 s | `make pnr` |
| synthesized netlist: equivalence, a POST that fails one faulty segment, reset from X | proved, passes, every control output known | proved in 2 s; `lbist_post_full`, `lbist_fixed_cost` and `lbist_dump_long_chain` pass; every control output known in three reset runs | `make netlist` |
| line and branch coverage of the logic BIST RTL by its top-level tests | 90% each | 99.6% of lines (930 of 934), 98.3% of branches (339 of 345) | `make coverage` |
| test plan cover points | all | 62 of 62 | `make coverage` |
| proofs at the small configuration | each property proved or bounded with its depth | 7 tasks pass: 2 unbounded, 4 bounded at 44 to 60 steps, 1 cover | `make formal` |
| mutation rows of the logic BIST | each killed or proved equivalent, at most two waived | 30 rows: 28 killed, 2 proved equivalent (one on its unit, one by a formal proof in the block), none waived | `make mutants` |
| the logic BIST's share of a CI run | not set | top-level suites 45 s (simulator of record) and 170 s (Verilator), JTAG test 51 s, model checks 4 s, coverage 42 s, proofs 573 s (the sum of its seven tasks), each beside the memory BIST's runs of its step | `.ci/run` |


### Test-access and repair-data hub

| figure | requirement | measured | make target |
|---|---|---|---|
| `repair_ready_o` after the release of `rst_ni`, 256 fuse words answering in 4 cycles, eight engines requesting | 1,500 cycles | 1,224 cycles | `make test` (`hub_load_full_array`) |
| worst fuse answer, eight engines requesting at once | 12 cycles | 10 cycles | `make test` (`hub_load_full_array`) |
| full collect of eight engines, no pass-through traffic | 2,000 cycles | 1,183 cycles | `make test` (`hub_collect_full_eight`) |
| pass-through beside a running collect | one collector transfer plus 2 cycles beyond the engine's transfer (14 cycles here) | 9 cycles (5 with the bus free) | `make test` (`hub_pass_beside_collect`) |
| store window write with eight engines loading | 24 cycles | 11 cycles | `make test` (`hub_regs_window_write_bound`) |
| POST of a full memory BIST fed by the hub beside seven engines loading | 56,000 cycles | 51,500 cycles, worst fuse answer 10 cycles | `make test` (`hub_post_mbist_seven_engines`) |
| random traffic against the reference model | every transaction agrees | 280 transactions in six cases on fixed seeds, small and default configuration, all agree | `make test` (`hub_random_*`) |
| scan path, link rules, hierarchy two levels deep, OpenOCD | every case passes | 18 JTAG and system cases and the OpenOCD test pass | `make test` (`hub_jtag_*`, `hub_system_*`, hub OpenOCD) |
| worst setup slack at 480 MHz, ASAP7 slow corner, before layout | 0 ps or more | +44.0 ps (`clk_i`), +133.0 ps (ports), paths between `tck_i` and `clk_i` +1,900.5 ps and +1,836.1 ps, 10,054 cells, 2,130 registers | `make synth` |
| layout of `cmb_hub_top` with its store macro, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | setup +126.3 ps (slow) and +220.6 ps (fast), hold +51.2 ps and +22.4 ps, no unrouted net, no DRC violation, 12,748 cells, paths between `tck_i` and `clk_i` +1,876.3 ps (slow) and +1,986.9 ps (fast) | `make pnr` |
| TDO return through the bypass chain, `port_tdo_i` to `tdo_o`, slow corner | 2 ns (10% of the TCK period at 50 MHz) | 1,065.1 ps (+934.9 ps) | `make pnr` |
| TMS forwarding, `tms_i` to `port_tms_o`, slow corner | 1 ns (5% of the TCK period) | 83.2 ps (+916.8 ps) | `make pnr` |
| `port_tms_o` and `port_trst_no` from the hub's own TCK registers, slow corner | 5 ns after the falling edge (25% of the period) | +4,632.8 ps | `make pnr` |
| routed netlist equal to its RTL | proved | proved in 8 s | `make pnr` |
| synthesized netlist: equivalence, power-on load, a JTAG case, reset from X | proved, passes, every control output known | proved in 5 s; `hub_load_full_array` (ready after 1,224 cycles) and `hub_jtag_link_subsets` pass; every output known after `rst_ni` and `trst_ni` in `hub_reset_rst_mid_traffic` and `hub_reset_trst_mid_traffic` | `make netlist` |
| line and branch coverage of the hub RTL by its top-level and JTAG tests | 90% each | 99.4% of lines (1,080 of 1,086), 99.1% of branches (435 of 439) | `make coverage` |
| test plan cover points | all | 41 of 41 | `make coverage` |
| proofs at the small configuration | each property proved or bounded with its depth | 7 properties: links change only in Run-Test/Idle or on a reset or loss, linked TAPs follow the host, PROGRAM's writes, fuse answers and the engine bus proved unbounded; the marker after both read-backs bounded at 116 steps (on an earlier commit, left out of CI, see known issues); no collector write to a HELD word bounded at 100 steps; four cover tasks reached | `make formal` |
| mutation rows of the hub | 30 rows, each killed or proved equivalent, at most two waived | 30 rows (three of them restored on the lines that now do the jobs of rows whose lines changed): 27 killed, 3 proved equivalent by formal proofs in the hub, none waived | `make mutants` |

## Known issues

No test is known to fail, and `dv/tests/known_failures.txt` has no entry. No
cover point of the three blocks is accepted as missed
(`dv/tests/known_cover_misses.txt` has no entry). The checks below are
skipped, limited or over their aim:

- The bridge liveness proof runs in CI but took 968 s in the last run (790 s
  to 1,249 s in earlier ones), over the five minutes aimed at for one proof.
  Narrower counters and a shorter bound on the target did not make it
  faster. Turning off the prover's restart schedule took it from 1,545 s to
  469 s when run alone on a loaded machine.
- A CI run is close to its aim of half an hour. With the whole mutation
  table and a long TAP case in CI, two runs took 37 minutes, with the formal
  lane on two jobs the longest at up to 2,217 s. With three formal jobs and
  the longest cases started first a run took 28 minutes, with the coverage
  lane the longest at 1,678 s, and the next run, on the same steps, 35
  minutes, with every lane slower (coverage 2,105 s, formal 2,003 s). Earlier
  runs on a busier machine took up to 42 minutes, so a run can exceed the
  aim.
- The bridge proofs assume resets at least three clock edges long and eight
  quiet edges between them.
- The memory BIST's margins before layout (`make synth` in the measured
  results) are thin and move between synthesis runs by up to about 125 ps,
  also on paths that no change reached, because synthesis trades spare slack
  for area. The port-to-port margin lies on the history write enable through a
  collar.
- Every path between `tck_i` and `clk_i` is bounded at one `clk_i` period,
  which the handshakes of the bridge allow. The bound is far above the
  crossing paths as built, so it rules out an unbounded crossing word but does
  not hold a word's skew against its request any tighter.
- Coverage is measured on the top-level tests only. The unit testbenches would
  add a build each and do not fit the CI time.
- The layout covers `cmb_top_small` and the history collar. The hash-head and
  Huffman collars are not laid out at full size, and the full design is
  synthesized and timed (`make synth`) but not laid out. Only the router's DRC
  is checked.
- The macro port budgets start from the flow's SRAM macros, which have
  typical-corner figures only, and a 150 ps allowance for the wiring between a
  collar and its macro that has not been measured. The history macro is mapped
  onto a pair of one-port macros, and both of its ports take their figures.
- The equivalence proofs let registers merge or move instead of pairing them
  one to one. On `cmb_top_small` the proof does not check glitches on clocks
  and resets or the crossings between `clk_i` and `tck_i`.
- The netlist simulation has no delays, and the routed netlists are proved but
  not simulated. The netlist runs leave out the spare-row defects and the
  cover points.
- The specification gives no bound from a window's grant to the start of a
  repair, which waits for the tester's word and the analyzer. No top-level
  test places the end of a transparent pass on the grant of a repair, or two
  unrepairable results on different streams in one cycle. The unit testbenches
  of the repair manager and the fault response cover both.
- The change that moved the quiesce unit's request fields and window into
  the memory BIST's window scheduler is proved equal only on that unit
  (`cmb_sched_win` with the quiesce unit inside, from reset, at both
  configurations). Four routes on the whole `cmb_top_small` gave no answer
  within 15 minutes, because the moved registers have no partner on the other
  side. The memory BIST suite passes unchanged after it.
- Mutation row m14 (the reset value of the bridge's diagnostic acknowledge)
  survives and is waived with its reason in `dv/mutants/waivers.tsv`. The
  mutated acknowledge lasts only until the engine half first sees the
  diagnostic request low after its reset, so the TCK half never copies on it,
  and its one effect is a link echo that falls one `clk_i` cycle later after a
  reset. That can put off BUSY's fall, the first status snapshot and a pending
  diagnostic request by about one TCK cycle, which the interface does not
  bound after a reset.
- Two cover points stand in for their outcomes at the ports only: a START
  within two cycles of the fall of the quiesce acknowledge, and three
  correctable ECC events on history macros in one cycle.

Logic BIST:

- Five of its seven proofs are bounded (44 to 60 steps), because they did
  not finish unbounded on the whole block. The depths reach one whole test
  and the first stalls and pops of a dump unload, but not a second pattern of
  a software run.
- The fixed-cost bound of `L*D+2G+64` cycles holds for segment resets of up
  to 16 cycles, which every shipped configuration has. Longer resets are
  bound by `L*D+G+R+48`, and dump runs by the reads.
- The longest entry (65,535 patterns) was checked against the model outside
  the suite only. The random start of the two-state runs covers the block,
  not the segment models.
- The segment and scan port budgets (70% and 60% of the cycle to the engine)
  are not checked against a real engine's scan trees, and the segment model
  stands in for the engine, so no figure here speaks of fault coverage of
  the engine's logic.
- The simulator of record reports one unique-case violation in the
  sequencer at time 0 of each logic BIST case and of the hub system cases,
  which hold a logic BIST, while the state is unknown before the reset acts. The test runners do not fail on such a message; the
  Verilator runs, built with assertions, fail on any unique-case violation.

Test-access and repair-data hub:

- Mutation rows m69, m73 and m77 are proved equal by formal proofs at the
  small configuration, in the repair-side proof environment, whose store RAM
  returns any word and whose APB, engine and fuse array requesters keep their
  protocols. Runs at the default configuration and without the engine
  request assumption passed once and are not part of CI.
- The specification does not give the cycle in which a bridge access or a
  fuse request reaches the register file or the store. The cases of review
  rows HR-08, HR-12 and HR-13 therefore move one request across the other a
  cycle at a time and check the order and the outcome of each step. The case
  of an APB and a bridge access in one cycle finds its step from the register
  file's request lines, and the netlist runs leave it out.
- The proof that PROGRAM marks a record only after both read-backs is bounded
  at 116 steps, which reaches the first records of a PROGRAM only, and the
  collector's proof at 100 steps. The marker proof passed in 458 s on the RTL
  of an earlier commit, but on the final RTL it had reached only 106 steps
  after 2,443 s in a CI run, so CI's formal step leaves it out
  (`FORMAL_SKIP`) and only `make formal` runs it, with its 3,600 s limit per
  task. Its property runs as SVA in every hub case. Both replace the store RAM with one that
  returns any word. The link proofs hold `clk_i` stopped.
- The hub's margin before layout on `clk_i` is small (`make synth` in the
  measured results, from `psel_i` to the engine bus's write data), and one
  earlier synthesis run missed by 2 ps on the path from `eng_pready_i` into
  the bus master. Every layout met.
- The fuse answers are gated by `eng_rst_ni` without a flop, so `eng_rst_ni`
  must arrive within 35% of the cycle, and the scan path assumes for every TAP
  on a port a clock-to-TDO of at most 2 ns and TMS, TDI and TRST taken 6 ns
  after the falling edge of TCK (10% and 30% of the period at 50 MHz), which
  the constraints of the memory BIST and the logic BIST give. Each engine's
  `penable_i` must be gated with its own select, because the engine bus
  shares its enable.
- The system test connects `cmb_top_small`, which has four macros, so every
  collect of it ends with COLLECT_ERR when it reads REPAIR4.
- The netlist runs simulate a copy of the netlist that declares the
  top's configuration parameter, and `hub_xcheck_outputs_known` does not run
  on the netlist because it reaches into the RTL's store array.
- The access segment's captured address and data have no reset, as in the
  memory BIST, so after TRST a four-state simulation shifts unknown bits into
  the TAPs behind the hub until the first access. `hub_reset_trst_bridge`
  therefore leaves the check of unknown outputs off for its first scan after
  TRST.
- The scan figures close at three boundaries with nothing to spare: a root's
  TMS at a child hub, a child's TMS at its TAPs, and a child's TDO through the
  root to the host. The wiring and the TCK skew between blocks must fit inside
  each block's own figures, and no check here measures them.
- The link unit testbench (`tb_hub_link`) runs in the simulator of record
  only. Its Verilator build did not finish within 25 minutes, so the unit
  runner skips it there and says so.
