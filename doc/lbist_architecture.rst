Logic BIST architecture
=======================

The logic BIST controller runs pseudo-random scan tests on the logic of one
DEFLATE engine, one segment at a time. A test shifts patterns from a PRPG
through a phase shifter into every chain of the segment, gives one or two
capture pulses, and compacts the responses in a MISR whose final value is
compared with a signature stored beside the test. The controller is a block
of its own, ``cmb_lbist_top``, with its own file list
(``rtl/cmb_lbist_top.f``) and register header
(``include/cmb_lbist_regs.h``). It shares with the memory BIST only library
units: the TAP controller, the clock-crossing bridge, the synchronizer and
the quiesce handshake unit.

::

         APB4          TAP (TCK)       test-data ROM     quiesce, live
          |                |                 |                 |
   +------v------+  +------v-------+  +------v------+  +-------v-------+
   | u_regs      |<-| u_access     |  | u_ctrl      |<-| u_sched       |
   | registers,  |  | cmb_tap,     |  | fetch,      |  | POST, slices, |
   | records,    |  | SIBs,        |  | isolate,    |  | quiesce,      |
   | errors, irq |  | cmb_bridge   |  | release,    |  | rotation      |
   +------+------+  +--------------+  | outcomes    |  +-------+-------+
          ^   ^                       +--+----+-----+          |
          |   | dump head                | cmd| seg_test/iso/xb/rst
          |   |                          v    +--------------------> segments
          | +-+-------+   +-------------------+   +--------------+
          | | u_dump  |<--| u_misr            |<--| u_seq        |--> seg_se, seg_clk_en
          | +---------+   | select, mask,     |   | gaps, strobes|
          |               | fold, MISR,       |   | captures,    |
          +---------------| compare           |   | dump stall   |
             results      +---------^---------+   +------+-------+
                                    |                    | step
                         scan_out_i [seg][chain]   +-----v-------+
                                                   | u_prpg      |--> scan_in_o
                                                   | LFSR, phase |
                                                   | shifter     |
                                                   +-------------+

Units
-----

.. table::

   ================== ========================= ==================================================
   instance           module                    function
   ================== ========================= ==================================================
   ``u_prpg``         ``cmb_lbist_prpg``        32-bit LFSR with seed load, phase shifter from the
                                                constant table of ``cmb_lbist_taps_pkg``, scan-in
                                                register
   ``u_misr``         ``cmb_lbist_misr``        scan-out select and register, chain mask, fold,
                                                MISR, registered signature compare, dump slices
   ``u_seq``          ``cmb_lbist_seq``         scan-enable gaps, strobes at ``clk_i/D``, capture
                                                pulses, bit and pattern counters, dump stall
   ``u_dump``         ``cmb_lbist_dump``        four-entry dump FIFO with slice indices
   ``u_ctrl``         ``cmb_lbist_ctrl``        entry fetch and check, isolate, test, reset and
                                                release sequence, outcome, abort
   ``u_sched``        ``cmb_lbist_sched``       POST, slicing timer, quiesce handshake, rotation,
                                                live skip, deferrals, software runs
   ``u_regs``         ``cmb_lbist_regs``        APB4 slave, register file, records, error outputs,
                                                events
   ``u_access``       ``cmb_lbist_access``      TAP, two-SIB network, bridge to the register file
   ================== ========================= ==================================================

The package ``cmb_lbist_pkg`` holds the configuration struct with its three
shipped values, the entry format, the ROM request and response, the run
request, the result and the register file's input and output structs.

Test flow
---------

The scheduler decides which segment and entry run next and hands a run
request to the run control. The run control reads the entry, checks it,
walks the segment through isolation, hands the sequencer one command with the
segment, lengths, seed, mask and signature, and brings the segment back
through its reset when the sequencer reports the end. The sequencer owns
the segment's scan enable and clock enable. It tells the pattern source when
to step and the response side which strobes to compact or dump. The result
of every run, deferrals included, goes to the register file as one result
word, and the register file keeps the records, the run status and the error
outputs.

At POST the run control reads the next entry of the list while the current
test runs, so consecutive tests of one segment cost no fetch. A slice learns
its segment at the acknowledge and fetches inside its window.

Pattern source and response side
--------------------------------

The PRPG is stepped once per strobe. The phase shifter is a parity tree over
the rows of a constant table (``doc/lbist_taps.rst``) generated by
``rtl/cmb_lbist_taps.py`` and registered into the scan-in register, so
``scan_in_o`` comes straight from flops. A row has at most 19 taps, five
levels of two-input XOR gates.

The scan-out bits of the segment under test are selected and registered at
the strobe edge. In the next cycle they are masked, folded onto the MISR
inputs and compacted. The compare against the expected signature is
registered a cycle later, so no path carries the 64-bit equality into a
control decision in the same cycle.

The dump FIFO takes each masked slice of the last unload of a dump run. The
clock enable is a flop, so a strobe is decided a cycle ahead, and its slice
reaches the FIFO a cycle after the strobe. The sequencer therefore holds back
a strobe while the free entries are no more than the slices in flight.

Quiesce handshake
-----------------

The four-phase handshake keeps the memory BIST's rules: a request is never
withdrawn before its acknowledge, a time-out gives the run up and releases the
later grant unused, and after ``rst_ni`` the first request waits for the
acknowledge to be low for ``QSC_TIMEOUT`` cycles. ``u_sched`` builds it on
``cmb_qsc``, the memory BIST's handshake unit, which carries only the
request, the acknowledge, the time-out and the events. The requested streams
and tables and the window of macros belong to the memory BIST's scheduler,
so the logic BIST has none of them.

Access
------

``cmb_tap`` is reused with the logic BIST's IDCODE and instruction code as
parameters. The two-SIB network has a status segment and the register-access
segment of the memory BIST, and ``cmb_bridge`` carries the accesses into the
``clk_i`` domain with its busy bit and target-ready wait. The bridge's own
status and diagnostic snapshots are not used. The status segment takes its
snapshot through a handshake of its own, whose engine half loads only after
it has seen the request low since its reset, and whose TCK half drops a
pending request while the target is not ready. An ``rst_ni`` pulse in the
middle of a snapshot therefore can neither change the held word under the
TCK half's copy nor leave that half waiting.

Timing and layout
-----------------

The block is synthesized and laid out with the memory BIST's SDC, and its TAP
ports and the crossings between TCK and ``clk_i`` are constrained as the
memory BIST's are (Architecture, Timing). Every output to the segments,
``scan_in_o`` included, comes straight from a flop, and the scan-out bits go
through the segment select straight into the scan-out register, so the engine
keeps most of the cycle for its own scan trees and clock gates. The SDC gives
the engine 70% of the cycle after the segment outputs, for the buffer trees to
every chain head and scan cell and for the clock gates, and 60% before the
scan-out inputs, for the gated clock of the last cell and the way across the
segment. The APB, ROM, quiesce and error ports get half the cycle on each
side, as in the memory BIST.

The quiesce acknowledge reaches the run result in its own cycle, because a
time-out is decided in its expiring cycle. The register file therefore takes
that result only for its run status, and the records and error outputs follow
the run control's registered result.

The measured figures of synthesis, layout and the routed-netlist proof are
given in the Measured results section of the README, each with the make
target that measures it.
