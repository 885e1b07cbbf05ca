Verification
============

The top-level tests check ``cmb_top`` in the default configuration with
SRAM models on all 24 macros, engine traffic generators, a fuse box model and
APB and TAP drivers. Every expected value comes from a transaction-level
reference model written from the interface specification. A test case is a
short Python file. The model runs the case and writes a plain stimulus file,
with the expected result of every read filled in, and the testbench executes
that file in the simulator and compares as it goes.

Reference model
---------------

The model (``dv/model/cmb_model.py``) holds the macros, the collar path, the
register file, the fuse load and POST. It works per transaction and has no
notion of cycles. A run is simulated macro by macro with Python integers as
bit vectors, and the fails are then merged into the run's order. A fault-free
POST of all 24 macros takes about 0.3 s.

.. table::

   ====================== =====================================================
   part                   what the model does
   ====================== =====================================================
   macros                 ``depth`` rows of ``W + 1`` bits per macro, initial
                          contents zero and unknown after every later
                          ``rst_ni``, faults on physical cells
   spare rows             two per collar, kept across ``rst_ni``, stuck bits
                          as injected by force in the testbench
   collar path            remap of up to two rows, column shift, copy of bit
                          ``W - 1`` into the spare column without a column entry
   runs                   March C- or ``PROG0`` onward, backgrounds, up and
                          down order, ``ADDR_LO``/``ADDR_HI`` and span rules,
                          logical and physical space, compare mask, ops past a
                          macro's depth ignored
   results                fail records (row, lowest failing physical column,
                          multi-bit), order by op then macro index,
                          ``RUN_FAILS``, capture, ``MACRO_FAIL``, ``FAIL_CNT``
   stop-on-fail           capture of fail ``k + 1``, ``RUN_FAILS = k + 1``,
                          counts and flags given as a range, macro contents
                          marked unknown after the stop
   fuse load              entry checks, ``REPAIR`` words, ``FUSE_ERR`` bits
                          and event
   POST                   waves of ``BUDGET`` macros in index order, each an
                          automatic March C- over the wave's largest depth
   register file          reset values, refusal rules, ``STATUS``, ``EVENT``
                          and ``irq_o``
   analyzer               the fail records of every macro of a completed
                          logical run or POST wave go through the lane and
                          allocation reference of ``cmb_bira_model.py``, which
                          gives ``ANA``, ``PROPOSAL`` and the spare defect
                          record
   transparent tester     ``TT_CTRL``, ``TT_LO``, ``TT_HI`` and ``TT_COUNT``,
                          and one pass over a macro word by word (R1, W1 with
                          ``~D``, R2 checked on every logical bit, W2 with
                          ``D``) through the remap and the column shift
   fault response         fences from unrepairable verdicts (the stream of a
                          history macro, or every stream and the tables),
                          ``FENCE``, ``FENCE_SET``, ``FENCE_CLR``, ``MCE``,
                          the ``FENCE`` event, the ``job_retry_o`` pulses of
                          each stream, dropped engine accesses on fenced
                          collars and fenced macros passed over by the sweep
   repair flow            pending repairs from repairable verdicts, lanes
                          seeded with pending lines, spare tests in physical
                          space adding to the defect record, re-analysis,
                          apply with ``ORIGIN``, retest and a second round,
                          unrepairable macros fenced, the repairs of POST, of
                          a window and of software runs before RELEASE
   quiesce handshake      windows of software runs, live streams dropped into
                          ``DROPPED``, a withheld acknowledge ending the run
                          with ``RUN_ABORTED`` and ``QSC_TIMEOUT``, ABORT
                          before the grant
   slices and ECC         ``ECC_CNT``, ``ECC_THRESH`` and the trigger, a
                          slice or table test as one analyzed March C- over
                          the window's macros followed by its repairs
   ====================== =====================================================

The repair flow, the slices and the handshake are modelled per transaction.
A test waits out a repair, a slice or a grant for the bound the
specification gives (8 cycles to launch each step, ``n + 32`` cycles a run
and 64 cycles of analysis), and a slice or table test is entered by the test
when it expects the block to make it. The steps of each repair are printed as
a note.

The model cannot tell how far a sweep gets in a given time. The pass and
skip counts of a swept macro, and the ``TT_PASS`` and ``TT_FAIL`` events, are
therefore left out of the compare unless the test waits for an exact pass
count of a macro, in which case the model runs that many passes over it. The
contents of a faulty macro swept an unknown number of times are marked
unknown. The reference analyzer lacks one rule of the specification, which
the model adds: more than two must-repair rows or more than one must-repair
column set the overflow flag.

A fence follows its verdict within the analyzer's 64 cycles, and a history
macro under transparent test is fenced only at the end of its word. Until the
test has polled ``FENCE`` and ``MCE`` and waited 32 more cycles, the model
leaves the new fence bits, ``MCE`` and the ``FENCE`` event out of the compare
and refuses engine accesses to the macros concerned. A fence that changes
under engine traffic, or on a macro whose sweep counts are tracked, is
refused in the same way. The ``job_retry_o`` pulses are counted per stream
from the start of the simulation and are not cleared by ``rst_ni``.

A transparent pass with at least one fail is analyzed by the reference
analyzer on the pass's fail records in word order, with the macro's repair
state and defect record at that time, and an unrepairable verdict fences as
a run's does. The fence of a tracked macro by its own pass is accepted,
because the sweep passes over it from then on and its counts stay exact.
A pass does not add to the defect record. Its ``ANA`` and ``PROPOSAL``
words settle like a fence: the bits that change are left out of the compare
until the test has polled ``ANA`` or waited 66 cycles. A clean pass and a
pass cut short change nothing.

A swept macro that is not tracked may end a pass at any time. When all its
faults are stuck-at cells, the result of that pass is known, because a stuck
cell fails a transparent check whatever the data, and ``ANA`` and
``PROPOSAL`` are then compared on the bits that agree with both outcomes.
With any other fault the two words are not compared. If such a pass can end
unrepairable, the model refuses reads of ``FENCE``, ``MCE`` and ``EVENT``,
an ``irq_o`` check with the ``FENCE`` enable and engine accesses to the
stream until the stream is fenced or ``rst_ni`` is applied.

Contents the model cannot know (after a stop, an abort, a reset in mid-run or
under engine traffic) are marked unknown, and a case that would read them is
rejected when its stimulus is generated. ``dv/model/test_cmb_model.py`` holds
hand-worked checks of the model and runs with or without pytest.

Fault models
------------

Faults act on physical cells of the macro models. They are applied in this
order: address decode, write data into the cells with the stuck-at and
transition faults, coupling effects, and reads with the stuck-at values
forced.

.. table::

   ===================== =========================================================
   fault                 behaviour
   ===================== =========================================================
   stuck-at              the cell always reads ``v`` and writes do not change it
   transition            a rising (falling) fault keeps a 0 (1) when 1 (0) is
                         written over it
   coupling              a 0 to 1 (trigger 0) or 1 to 0 (trigger 1) write
                         transition of the aggressor inverts (effect 0), clears
                         (1) or sets (2) the victim after the write, in the same
                         word or another
   address decoder       every access to ``from_row`` reaches ``to_row``
   spare row defect      a bit of ``u_spare.rows_q`` of a collar is forced
   ===================== =========================================================

A stuck cell keeps its stored value, so it never triggers a coupling. A
coupling effect is not a write and ignores transition faults.

Testbench
---------

``dv/tb/tb_top.sv`` reads the stimulus named by ``+stim=`` and ends with
``TEST <name> PASS`` or ``TEST <name> FAIL: <reason>``. A failure also raises
``$error``, and a cycle watchdog (``+max_cycles=``, 2,000,000 by default) ends
a hung test. The clock period is 2,084 ps and TCK runs freely at 50 MHz unless
a test changes it. Besides the stimulus checks, the testbench checks at every
clock edge while ``rst_ni`` is low that ``pready_o``, the fuse request and the
macro ports are idle and that the engine read data is zero. ``+trace`` prints
the APB and fuse ports every cycle.

Each engine port carries either the traffic generator of its macro or a
directed access from the stimulus. The traffic generators keep a shadow
memory and check every read. On a fenced macro a generator expects every read
to return zero and leaves its shadow unchanged. Idle slots are random at the set percentages or
alternate with busy cycles. A history generator can also write every row of
a range in turn and read the range back against its shadow.

For the transparent tests the testbench checks, on history macros without a
remap or column entry, that every engine access appears on the macro port in
its own cycle with the same row and data. Around a March start it can watch
one macro and fail on any write of a word other than all zeros or all ones
after the first such write, which is a tester write after the March began.
The traffic generators are stopped at every ``rst_ni`` assertion and may be
restarted afterwards. Their shadows are cleared at the assertion, because the
macro contents are scratch across the reset, so only words written since are
checked.

A job scheduler model answers the quiesce handshake. By default it raises
the acknowledge four cycles after a request, holds the engine traffic of the
window's macros from two cycles before the acknowledge until it falls, and
then clears their shadows, because a stream that is not live holds no data
across a window. A test can delay or withhold the acknowledge, raise one
before any request and mark streams live, which the model takes at its next
job boundary and whose traffic it never holds. It fails on a request raised
while the acknowledge is high, a request withdrawn before its acknowledge,
fields that change while requested and a first request after ``rst_ni``
before the acknowledge has been low for ``QSC_TIMEOUT`` cycles. On the
streams a test names, and on the tables, it fails on a macro access without
an engine access outside a window that holds the macro, and it checks that a
grant expected to be released unused sees no test. It logs the requests for
the tests to compare. An ECC generator gives ``ecc_ce_i`` bursts and
``ecc_ue_i`` events per macro.

The testbench counts the ``job_retry_o`` pulses of each stream and fails on a
pulse longer than one cycle, on an unknown value of ``mce_o``,
``stream_fence_o`` or ``job_retry_o`` out of reset, and on any of them high
while ``rst_ni`` is low. A fence check compares ``stream_fence_o``, ``mce_o``
and the pulse counts with the model and ``stream_fence_o`` with a read of
``FENCE``.

The one-result tests also count the rises of ``mce_o``, ``irq_o`` and
``stream_fence_o``. Software clears are placed at cycle offsets from a raise.
Offset 0 is a clear that, alone, would make the output fall in the cycle in
which the raise makes it rise, so the set wins there. A calibration run of the
same case measures how many cycles after the start each output rises and how
many cycles after the end of its write each output falls, and the later runs
check that every write fell where it was planned.

For a fence during a transparent word the testbench follows the tester's ops
on both macros of the stream at the macro ports (R1, W1 of ``~D``, R2 reading
``~D``, W2 of ``D``) and records the fence's offset from W1. From the fence
on it fails on a new word of the tester on the stream, on a W1 more than one
cycle after the fence and on a word left between W1 and W2, and it reads the
row back through the macro model's backdoor. The traffic generators of the two
macros take the collar's state from this monitor. A collar serves the engine
before the fence and while the tester's word runs on, and drops from the cycle
after W2 of that word (reads of zero and no write reaching the macro). Any
other collar of the stream may serve or drop for two cycles after the fence,
which leaves room for the registered stop of a word before its W1, and drops
from then on. Writes are kept off the tester's rows, whose data the generators
take from the model.

For the quiesce window of a software run on one history macro, the testbench
follows the tester's words on every history macro from before the sweep
starts, while the engine leaves them idle. With g the first cycle in which
``qsc_ack_i`` is high, it fails on an R1 or a W1 of the tester on either macro
of the stream from g+2 until the request falls. It counts the reads and writes
of the window's March on the run's macro against the program, and tells the
March from the tester by its first op, the write of zero to row 0.

An APB transfer can be placed so that its first access cycle falls a given
number of cycles from the first cycle of a port event after the ``rst_ni``
release. The events are the fuse request of a macro and the rise of
``mem_ready_o`` or ``irq_o``. A transfer due at or before its event is placed
from the cycle of that event after the previous release, so the stimulus up to
it must repeat, and the event must fall in the same cycle again. Where the
model cannot tell on which side of the end of the fuse load, POST or a run a
START falls, the stimulus carries the steps for both answers and the testbench
runs those of the answer seen. Such STARTs are then checked against
``STATUS`` reads at the same offsets. Each START must be refused exactly where
its read shows a run, the fuse load or POST, and the reads must go from
showing one to showing none once over the offsets.

The TAP driver can leave Run-Test/Idle after an exact number of TCK cycles
there between scans, and it fails when the stimulus comes too late for that.
It can also move the next rising TCK edge to a given offset from a rising
``clk_i`` edge.

A TAP write can be placed against an APB write. The scan stops in Exit1-DR,
the rising TCK edge into Update-DR is moved to a given phase after a rising
``clk_i`` edge, and the first access cycle of the APB write falls a given
number of cycles from that edge. The specification does not give the cycle in
which a bridge access reaches the register file, so the model runs both orders
and the stimulus carries the steps of each answer, as for a START at the end
of the fuse load. The order itself is found by a second pair placed the same
way, a write of one register from each port, whose value read back names the
port that wrote first. A placed START must give the answer of that order, and
the order must switch once over the offsets, from the APB write first to the
TAP write first.

Tests
-----

.. table::

   ========================= ===================================================
   test                      what it covers
   ========================= ===================================================
   ``regs_basic``            ``ID``, reset values, read back of every RW
                             register and of ``PROG0`` to ``PROG15``
   ``regs_refuse``           unmapped offsets, read-only registers, strobes,
                             START refusals, writes during a run, ABORT and
                             RELEASE without effect, ABORT of a run,
                             ``irq_o``
   ``dr14_limits``           ``BUDGET`` 0 to 15 and ``MASK`` with 0 to 24 bits
                             over APB and over the bridge
   ``post_full``             fault-free POST of all macros at budget 8, cycles
                             from reset release to ``mem_ready_o`` printed
                             against 56,000
   ``post_strap3``           strap 3 gives eight waves, checked on the macro
                             ports
   ``post_straps``           strap values 0, 1, 5, 8, 9, 12, 15 and 3
   ``post_faults``           POST with faults in four waves, refusals while the
                             fuse load and POST run
   ``post_disabled``         ``post_en_i`` low, dropped engine accesses and
                             ``PROTO_ERR``, a run while waiting, RELEASE
   ``fault_stuck``           stuck-at faults on each macro kind, logical and
                             physical space, the reruns ahead of the analyzed
                             run whose repair would hide them
   ``fault_transition``      rising and falling transition faults on each kind
   ``fault_coupling``        coupling within and across words on each kind, all
                             triggers and effects
   ``fault_addr``            address decoder faults on each kind
   ``diag_skip``             stop-on-fail with every skip count up to the
                             total, custom program and physical space, then
                             run-to-completion, whose repair comes last
   ``backgrounds``           the four backgrounds, both orders, ranges, compare
                             mask in both spaces, 16 elements, four-op elements,
                             one analyzed run after the others
   ``mixed_depth``           one macro of each kind over the full span, logical
                             and physical
   ``repair_fuse``           accepted and dropped fuse entries, ``REPAIR`` and
                             ``FUSE_ERR``, repairs hiding faults in logical space,
                             engine access through remap and column shift
   ``spare_defect``          forced defects in spare rows seen in physical space
                             and through the remap
   ``tap_run``               IDCODE and BYPASS, register access through the
                             bridge, a run configured, started, polled and read
                             over the TAP, diagnostic segment, refused starts
   ``tap_diag_scans``        the readback of one fail in four scans after a TAP
                             reset, at 50 MHz with one TCK cycle in
                             Run-Test/Idle between scans, after stop-on-fail
                             runs on macros 21 and 22 in turn, at eight phases
                             of TCK against ``clk_i``, with SIB diag alone and
                             with SIB status for DIAG_PENDING, the segment
                             against the model's capture
   ``dr06_status_phase``     20 physical-space runs ending with a fail, which
                             no repair hides, status polled at varied TCK
                             periods until RUN_DONE, never without RUN_FAIL
   ``dr07_start_at_release`` APB START and a TAP launch in the first cycles after
                             ``rst_ni`` release are refused, POST completes
   ``start_load_end``        POST disabled, fuse words answered in the fourth
                             cycle of each request and a run programmed during
                             the fuse load, then a START and, after a new
                             reset, a ``STATUS`` read at each cycle from 1 to
                             12 after the first cycle of the last fuse request:
                             ``STATUS`` shows the fuse load running or over, a
                             START is refused exactly where ``STATUS`` shows it
                             running, and an accepted run ends as the model
   ``start_post_end``        the same fuse box at budget 8, a run programmed
                             during a second POST and started in the first
                             cycle with ``mem_ready_o`` high: accepted, ends as
                             the model
   ``start_run_end``         a second START and, after a new reset, a
                             ``STATUS`` read at each cycle from 4 before to 4
                             after the rise of the ``RUN_DONE`` interrupt of a
                             run, while waiting for RELEASE and after it: a
                             START is refused exactly where ``STATUS`` shows
                             the run active, and an accepted run ends as the
                             model
   ``start_range_race``      reduced configuration, a TAP write of ``ADDR_LO``,
                             ``ADDR_HI``, ``MASK`` or ``RUN_CFG`` against an
                             APB START, and the same APB writes against a TAP
                             START, at each cycle from 6 to 19 after the
                             Update-DR edge and at three TCK phases: writes
                             that make the row range bad or good, ``MASK``
                             zero, a shallower macro and the PHYS bit. A
                             START that acts first is judged by the old
                             values and, if accepted, refuses the write, and
                             one that acts second is judged by the new
                             values. Each answer (``PSLVERR`` or ACC_ERR) and
                             ``CMD_REJECT`` are as the model gives, and an
                             accepted run ends on the rows of its values,
                             which a stuck cell in each range shows in the
                             capture
   ``dr08_trst_update``      TRST at 21 delays after Update-DR of a TAP write,
                             the register holds the old or the new value and the
                             bridge works afterwards
   ``reset_midrun``          ``rst_ni`` during a run and engine traffic, a read
                             in the first cycle after it, words written after
                             the reset read back, traffic resumed
   ``trst_midrun``           ``trst_ni`` during a run, a TAP access straight
                             after, the run completes unchanged
   ``traffic_run``           runs beside engine traffic on twelve macros, engine
                             accesses to run macros dropped during a run
   ``random_init``           random two-state start of the design, short run
   ``random_init_post``      random two-state start with POST
   ``reset_small``           reduced configuration, ``rst_ni`` during the fuse
                             load and each POST wave and during a run,
                             ``trst_ni`` during POST
   ``netlist_repair``        reduced configuration, stuck rows in a history and
                             a Huffman macro found by POST, analyzed,
                             repaired and retested, engine data through the
                             remaps and traffic around them; it reaches into
                             no design hierarchy and also runs on the netlist
   ``tt_regs``               ``TT_CTRL``, ``TT_LO``, ``TT_HI``, ``TT_STATUS``
                             and ``TT_COUNT`` reset and read back, range
                             refusals, read-only and unmapped offsets, no sweep
                             before ``mem_ready_o``, ``TT_FAIL`` and ``TT_PASS``
                             with ``IRQ_EN``, a new range taken at the next pass
   ``tt_small``              reduced configuration, ``TT_HI`` at the depth
                             refused, full passes under traffic
   ``tt_traffic``            sweep of rows 100 to 131 of all history macros
                             under traffic with half the slots idle, four
                             macros with writes aimed at the range, engine
                             accesses checked on the macro ports, pass counts
                             in sweep order, no fails
   ``tt_pass_time``          one pass over a whole history macro under traffic,
                             random and alternating idle slots, cycles printed
                             against 32,768
   ``tt_defects``            stuck-at, transition, coupling and address decoder
                             faults and a spare row defect behind a remap on
                             live streams, so that repairs stay pending, exact
                             passes with fail counts, a repairable first pass
                             and an unrepairable second pass seeded by the
                             pending repair, which neither fences nor drops
                             it, three repairable passes over the remap,
                             engine reads of the contents the faults left
   ``tt_analysis``           a stuck cell found by a pass gives a repairable
                             verdict and its proposal, multi-bit fails in three
                             rows of macro 11 give an unrepairable verdict with
                             overflow, a fence of stream 5 once the tester
                             has left the macro, ``mce_o``, one ``job_retry_o``
                             pulse, the ``FENCE`` event and ``irq_o``, a pass
                             cut short by clearing SWEEP and a clean pass
                             leaving ``ANA`` and ``PROPOSAL`` unchanged,
                             traffic on five other macros, macro 11 restored
                             after ``FENCE_CLR``
   ``tt_stop``               SWEEP cleared at 60 points with and without
                             traffic, every word read back against the shadow,
                             March runs on the macro after the clear and with
                             the sweep running
   ``tt_window_hold``        47 software runs on a random history macro with the
                             sweep over rows 0 to 7 and an ``ecc_ue_i`` pulse
                             on the macro at each cycle from 40 before the
                             acknowledge to 6 after it: no tester word starts on the
                             window's macros from the second cycle after the
                             acknowledge, a word with W1 by then runs on, the
                             March's ops and the runs' results as the model
   ``bira_post``             POST at budget 8 with fault maps on 14 macros,
                             ``ANA`` and ``PROPOSAL`` of every macro
   ``bira_post3``            POST at budget 3, maps in a wave that mixes
                             classes and in the last lane of a wave
   ``bira_runs``             analyzed software runs, results within 64 cycles
                             of RUN_DONE, stop-on-fail, physical and aborted
                             runs, compare mask, START right after RUN_DONE,
                             spare defect record kept until ``rst_ni``
   ``fence_hist``            a history macro unrepairable in POST: its stream
                             fenced, ``mce_o``, one ``job_retry_o`` pulse, the
                             ``FENCE`` event and ``irq_o``, dropped engine
                             reads and writes with ``PROTO_ERR``, traffic on
                             the other streams, the sweep passing over the
                             stream, ``MCE``, ``FENCE_CLR`` and ``FENCE_SET``
   ``fence_table``           unrepairable hash-head and Huffman macros from
                             software runs: every stream and table collar
                             fenced, no retry for a stream fenced already, March
                             runs on fenced macros, the table fence lifted by
                             ``FENCE_CLR`` of one stream, traffic afterwards
   ``fence_runtime``         a software run fences stream 3 while the tester
                             passes over macro 7 and traffic runs on other
                             streams: the tester leaves the stream and passes
                             over it, and macro 7 holds its data
   ``fence_reset``           fences and ``mce_o`` cleared by ``rst_ni``, a
                             fence restored by ``FENCE_SET`` before RELEASE
                             with POST disabled, found again by the next POST
   ``fwd_hist``              remapped rows of a history macro written and read
                             in the next cycle, back to back and in one cycle,
                             (w, r) elements in logical and physical space,
                             stuck spare row cells read right after a write
   ``fwd_table``             the same on a hash-head and a Huffman macro
   ``fence_again_tt``        a fence cleared by software comes back with the
                             next unrepairable transparent pass, twice
   ``fence_again_run``       the same with software runs, and a verdict on the
                             fenced stream without a retry
   ``fence_again_table``     every stream fenced again by a hash verdict, and
                             the Huffman verdict after one stream is cleared
   ``fence_once_hist``       a retest after a repair leaves each history macro
                             unrepairable, with MCE, the ``FENCE`` event and
                             ``FENCE_CLR`` written at offsets from 6 before
                             to 14 after the raise: one raise of ``mce_o``,
                             ``irq_o`` and ``stream_fence_o``, one
                             ``job_retry_o`` pulse, the clears kept
   ``fence_once_table``      the same with a re-analysis after a spare test on
                             the Huffman macros, each fencing every stream
   ``fence_hold_set``        ``FENCE_SET`` of stream 3 at 24 delays after an
                             R1 on macro 6, engine traffic on both ports of
                             macros 6 and 7, busy every other cycle and then
                             at random: the word restored, the tester gone
                             from the stream after its word, dropped accesses
                             and ``PROTO_ERR``, the data read back after
                             ``FENCE_CLR``
   ``fence_hold_verdict``    the same with an unrepairable Huffman run started
                             at 16 delays, whose verdict fences every stream
   ``reset_tt_window``       ``rst_ni`` at every cycle offset from R1 to past W2
                             of a transparent word under traffic, then words
                             written after the reset read back
   ``reset_engine_traffic``  ``rst_ni`` with APB, TAP and engine traffic, an
                             APB and a TAP access in the first cycle after it
   ``reset_tap_traffic``     ``trst_ni`` with a run, APB reads and engine
                             traffic going on, a TAP access right after it
   ``reset_status_snapshot`` reduced configuration, status scans running
                             without a break at TCK half periods of 2.5 and
                             10 ns, two ``rst_ni`` pulses of each width from
                             1 to 8 cycles at each offset from 0 to 23 and 0
                             to 63 cycles after a load of the status hold
                             register (past the load period of 19 and 58
                             cycles), a stopped run with five status bits set
                             before each pair: every capture of bits 10:3 was
                             held by the register file in one of the last 400
                             cycles, and the bridge's assertions stay quiet
   ``tap_link_return``       status and access scans without a break across
                             the power-on release of ``rst_ni``, across
                             ``rst_ni`` pulses whose release steps through one
                             scan in steps shorter than a TCK period, and
                             across ``trst_ni`` pulses at four TCK phases, at
                             TCK half periods of 10, 10.417 and 12.5 ns. Each
                             scan reads BUSY, TARGET_READY and ACC_ERR before
                             it shifts its GO bit in. TARGET_READY rises once,
                             BUSY reads one only with it and falls without a
                             launch, and at 10 ns some capture after an
                             ``rst_ni`` pulse shows the link wait. A GO from
                             that capture, GOs from every capture until one is
                             taken and a GO from the first capture with BUSY
                             clear are judged by ACC_ERR at the next capture,
                             and ``SKIP`` read over APB holds the data of the
                             last launch taken
   ``repair_post``           stuck rows on a history and a Huffman macro
                             repaired by POST before ``mem_ready_o``,
                             ``REPAIR``, ``ORIGIN`` and ``ANA``, engine
                             accesses and traffic over the repaired rows
   ``repair_spare_bad``      a multi-bit row and a bad cell in spare row 0 at
                             budget 2, the spare test, a re-analysis after
                             later waves rebound the lanes, the entry on spare
                             row 1
   ``repair_retest``         a retest fail outside a short run's range starts
                             a second round, and a macro still failing after
                             the first apply is made unrepairable and fenced
   ``repair_live``           a stuck bit on a live stream found by the tester,
                             ECC triggers held, the row found again by later
                             passes, exactly one repair once the stream is
                             released, no fence and no ``mce_o``
   ``unrep_classes``         a history, a hash-head and a Huffman macro made
                             unrepairable by bad spare rows, with the fences,
                             ``mce_o`` and ``job_retry_o`` of each
   ``sw_live_drop``          a software run whose mask covers a live stream
                             under traffic, ``DROPPED``, a mask entirely live
                             ending without a launch
   ``lock_slice``            skip-count reruns started with START and ``LOCK``
                             together, slices and an ECC trigger deferred, a
                             partial program in the store, a due slice kept
                             over a write of ``SLICE_PERIOD`` 0, the slice of
                             the tables running March C- and repairing a
                             fault, the capture untouched, a table test
                             already requested when ``LOCK`` is set
   ``restore_release``       ``REPAIR`` and ``FENCE_SET`` restored while
                             waiting for RELEASE, refused ``REPAIR`` writes,
                             the restored remap and column serving the engine
   ``repair_invalid_fields`` fuse words and restores whose invalid entries
                             carry field bits: ``REPAIR`` reads those fields
                             as zero, and ``ORIGIN`` follows the valid entries
   ``release_wait``          with POST disabled, a ``REPAIR`` write refused
                             during a software run and during the repair it
                             found, RELEASE written during the run and taken
                             once the repair has ended
   ``start_after_repair``    with POST disabled, a START accepted while a repair
                             is carried out, launched only after it
   ``qsc_late_ack``          an acknowledge before any request after reset, a
                             late acknowledge released unused, ``rst_ni`` with
                             a request up
   ``qsc_timeout``           a software request timed out (``RUN_ABORTED``,
                             capture kept), an ABORT before the grant, the
                             grants released unused
   ``qsc_ack_fall``          an acknowledge held high after the request falls,
                             a software run waiting for it ended by the
                             time-out, the event set once, the next window
                             once the acknowledge has fallen
   ``ecc_thresh``            ``ECC_CNT`` before ``mem_ready_o``, threshold 0
                             and saturation, a table test by a count above a
                             lowered threshold, a
                             transparent pass by ``ecc_ue_i``, a table test
                             by ``ecc_ue_i`` with the count kept
   ``slice_rotation``        the order of slice requests over the tables and
                             the streams with two streams live, a rewrite of
                             ``SLICE_PERIOD`` restarting the timer, period 0
   ``qsc_start_free``        a START written at each of eight cycle offsets
                             from the fall of the request of a run's window
                             while a slice is due: the waiting run goes first
                             up to one offset and the slice from it on, with a
                             single switch, and every run ends as the model
                             gives
   ``slice_table_due``       a table test by ``ecc_ue_i`` and the slice timer
                             falling due at ten offsets around one another
                             while the handshake is busy: the table test goes
                             before the slice of a stream without moving the
                             rotation, one window serves the tables' own slice
                             and the test; the same at eight offsets with the
                             handshake free, where the order switches once
   ``ecc_rotation``          a transparent pass by ``ecc_ue_i`` on macro 10,
                             then correctable events that bring macros 2, 7
                             and 14 to the threshold in one cycle: the passes
                             follow in rotation from macro 11 (14, 2, 7) and
                             the sweep goes on with macro 8, the counts clear
   ``repair_spare_column``   a must-repair column on a history macro whose
                             spare column has a stuck cell in row 700: the
                             column test records it, the re-analysis adds
                             spare row 0 for that row, the spare rows are
                             tested, then apply and retest, the engine served
                             by both; the same on a hash-head macro with the
                             stuck cell in a row a fuse entry already serves,
                             where the proposal stays as it was; two stuck
                             spare column cells on a Huffman macro taking
                             both spare rows, and three on a history macro,
                             which is unrepairable and fences its stream
   ``repair_spares_bad``     a must-repair column with the spare column bad
                             in one row and both spare rows bad: on a history
                             macro whose spare row 1 is bad only in the
                             replaced column, the second re-analysis puts the
                             row on spare row 1 instead of 0; on a Huffman macro
                             the second re-analysis is unrepairable and every
                             stream and the tables are fenced, with ``mce_o``,
                             the ``job_retry_o`` pulses and ``irq_o``
   ``tap_refuse``            over the TAP: a program write and a START during
                             POST, ``REPAIR`` writes with an entry the fuse
                             load would drop, during a run and after RELEASE,
                             a START, program and ``MASK`` write during a run,
                             ``TT_LO`` above ``TT_HI`` and ``TT_HI`` below
                             ``TT_LO``, and the same writes taken when allowed
   ``status_at_fail_end``    80 failing physical runs with TCK at ten clock
                             periods and the first status capture of each run
                             stepped in single clock cycles across its end,
                             RUN_DONE never seen without RUN_FAIL
   ``tt_unused_column``      exact passes over a history macro with stuck
                             cells in physical bit ``W`` and no column entry,
                             and over one with stuck cells in the column its
                             column entry replaces: no check fails, the
                             engine reads its data, a logical run is clean
                             and a physical run finds the cells
   ``tt_status_move``        ``TT_STATUS`` read every few cycles over sweep
                             moves and moves to triggered macros: a macro
                             newly under test is shown at the first or second
                             word of its pass
   ========================= ===================================================

The fault maps of ``bira_post`` are:

.. table::

   ========= ===================================================== ===============
   macro     map                                                   verdict
   ========= ===================================================== ===============
   0         row 100 fails in columns 3 and 40                     row
   1         three cells in distinct rows and columns, nine        two rows and
             records                                               a column
   2         fuse row 200 on spare row 0, spare row 0 stuck in     entry moved to
             column 9                                              spare row 1
   3         fuse column 5, cell of column 72                      row
   4         nine distinct cells                                   overflow
   5         multi-bit fails in three rows                         overflow
   6         column 17 failing in three rows, one more cell        column and row
   9         both fuse rows used, two new rows                     unrepairable
   10        multi-bit fail in a must-repair column                column and row
   8, 11     cells of the column that carries no data              clean
   16        hash, two cells of one column                         column
   20        Huffman multi-bit word                                row
   21        fuse column 36 and row 400, row 401 stuck in columns  row
             2 and 36
   ========= ===================================================== ===============

The unrepairable macros 4, 5 and 9 fence streams 2 and 4, and the test checks
the fences and dropped reads after POST.

``bira_post3`` puts three scattered cells on macro 15, a must-repair column
and one more cell on hash macro 16 and a multi-bit word on macro 17 (one
wave), nine distinct cells on Huffman macro 20 and one cell on macro 23.
The overflow of macro 20 fences every stream and the tables. The unrepairable
verdicts of ``fault_addr`` and ``fault_coupling`` are checked as fences at the
end of those tests.

``tap_link_return`` leaves three parts of the link rule unshown. After
``trst_ni`` the status segment is captured only after an IR scan and a DR scan
that opens the SIBs, and the link was back at the first capture in every run,
so no capture shows the link wait there. A GO set from a capture reaches
Update-DR one scan of 63 bits later, well after the link has come back, so
each GO from a link wait was taken. The interface decides at Update-DR, so
this is allowed, and the refusal of a launch in the link wait is met only by
the GOs that are shifted in from every capture. The capture after such a
refusal cannot tell it from a refusal with TARGET_READY still low. Power-on
is reached once a simulation, with one release time, and its release showed
no link wait.

Each test prints the verdict of the reference and the cost and state found
by the exhaustive solver for every analyzed macro.
Every software run in the tests is checked for its end within ``n + 32``
cycles of the START write (plus three cycles for the interrupt) through
``irq_o``, and then for ``STATUS``, ``EVENT``, ``RUN_FAILS``, the capture,
``MACRO_FAIL`` and ``FAIL_CNT`` of its macros.

Cover points
------------

The following must be seen in a passing suite:

* every fault type on each of the three macro kinds, in logical and physical
  space;
* a fail in the spare column, a fail in each spare row, and a fail hidden by
  a row remap and by a column entry;
* the capture of the first fail and of fail ``k + 1`` for every ``k`` up to
  the fail count, and a stop-on-fail run that completes;
* fails of two macros on the same op, ordered by macro index;
* every background, both address orders, a single-row range, ranges past the
  deepest macro, a compare mask in both spaces;
* each refusal rule with PSLVERR and with the access error bit of the TAP;
* every fuse entry check and a fuse word with a read error;
* POST with budget 8 and with eight waves, a failing POST, POST disabled;
* ``rst_ni`` during the fuse load, during POST, during a run and under
  traffic, and ``trst_ni`` during a run and during POST;
* TRST before and after the update of a TAP write, and status captures at
  many TCK phases around the end of a failing run;
* a transparent word aborted by an engine write, a skipped word, a stop
  before and after W1, a March start while a word is between W1 and W2;
* a transparent fail of each fault type and of a spare row behind a remap,
  and no fail from a defect in the column that carries no data;
* a repairable and an unrepairable verdict of a transparent pass, a second
  pass that changes the verdict, a pass cut short and a clean pass that leave
  the result alone, and a fence from a transparent verdict;
* every verdict with and without overflow, a moved spare row entry, a new
  column entry, a result kept by stop-on-fail and physical runs and cleared
  by an abort;
* a fence from POST and from a software run, for a history, a hash-head and
  a Huffman macro, a verdict on a stream fenced already, ``FENCE_SET`` with
  and without a fence in place, ``FENCE_CLR`` of one stream lifting the
  table fence, ``MCE`` cleared with the fence kept;
* a fence arriving while the transparent tester is on a macro of the stream,
  fenced macros passed over by the sweep, engine traffic on fenced and
  unfenced streams, fences lost with ``rst_ni`` and restored before RELEASE;
* a START accepted within two cycles of the fall of the quiesce
  acknowledge, correctable events on three history macros in one cycle, and
  a fail of the repair flow's spare column test in a macro row;
* a fence arriving at every cycle offset of a hold window, from the cycle in
  which W1 is accepted to the cycle in which W2 is accepted (0 to 4 cycles
  with the ports busy every other cycle), from ``FENCE_SET`` and from a
  verdict;
* ``MCE``, the ``FENCE`` event and ``FENCE_CLR`` written at every offset from
  0 to 8 cycles after the raise of one unrepairable result, on a history and
  a Huffman macro.

Running
-------

The runner generates every stimulus into ``build/tb`` and runs the tests in
parallel::

   python3 dv/run_tests.py --sim verilator
   python3 dv/run_tests.py --sim sim --sim-cmd "CMD" --sim-random "OPTIONS"

``CMD`` is the simulator's command template with ``{filelist}``, ``{top}``
and ``{seed}``, and ``OPTIONS`` the random start options with ``{seed}`` and
``{module}``, both taken from the make variables of the tool folder. Tests
are named on the command line to run a subset. The runner prints one line a
test and closes with ``N passed, M failed``. Under Verilator the error limit is
raised so that a run goes on past a failed design assertion, and the runner
then fails the test on the assertion message. ``python3
dv/model/test_cmb_model.py`` runs the model checks.

Known failures
--------------

No test is known to fail. A test that is known to fail is listed in
``dv/tests/known_failures.txt``, one entry a line with its test, its simulator
(sim, verilator or both), a regular expression of the failure message that it
excuses and its reason, and in the README's known issues. The runners show an
excused failure as KNOWN and do not count it. Any other failure of a listed
test fails the run, as does a line of the list that cannot be read. A listed
test that passes is counted as passed and reported on a LISTED line, so that
its entry can be removed.

A remap is applied only after the collar has left transparent mode. The
window holds its macros from the tester before any run or remap, which
``tb_sched`` checks, and a repair starts only when its collar is out of
transparent mode. The assertion ``a_no_remap_in_transparent`` of
``cmb_top`` fails any test in which a remap changes while a word is held.
``repair_live`` applies a remap to a swept stream. No test catches a word
between W1 and W2 at the moment of a remap, because the hold and the
assertion make that state unreachable at the top level.

Protocol models
---------------

The transparent testing protocol is checked by two Murphi models, which
``make model`` compiles and runs outside CI (Debian package ``rumur``). Both
hold one two-port history macro of two words and one data bit. This is the
smallest size at which an engine access collides with the word under test
while another word is left alone. The macro starts with every combination of
contents. Fields that are idle are left undefined, and a read of an
undefined field is an error.

The message model (``tt_messages.m``) has the engine, the collar with its two
ports, the tester and the stop control as separate processes. Ops and engine
accesses are atomic and any number of steps may pass between them. A port
holds at most one read in flight and serves a waiting engine request before
a tester op. Start and stop pass from the tester to the collar, and the end
of each word (done, aborted or dropped) and the stop acknowledgement pass
back, in order. A message that reaches a state that does not expect it is an
error.

The pipeline model (``tt_pipeline.m``) fires one rule per ``clk_i`` cycle. In
every cycle the engine may read either word, write either word with either
value, or leave each port idle, and the control may request a stop or start
the tester at either word. The model contains the macro with its one-cycle
read latency and old data on a same-cycle read and write, the op offer and
acceptance timing, the holding register, the hit decided at issue, and the
registered abort and stop request. It has no other bypass.

.. table::

   ==============  =========================================================
   property        check
   ==============  =========================================================
   data            an engine read returns the last engine write issued
                   before it (old data for a write in the same cycle)
   no lost write   every word outside the hold window holds its last
                   engine write
   no ~D left      the macro holds the engine data whenever the collar is
                   out of transparent mode, and when a remap or March start
                   is allowed
   window          in the hold window the macro holds ~D and the holding
                   register D, and R2 reads ~D
   progress        no deadlock, and a state without a word under test is
                   reachable from every state. In the pipeline model every
                   word ends within 16 cycles in which the port of its
                   offered op is idle.
   ==============  =========================================================

.. table::

   ===============  ========  ===========  ========
   model            states    rules fired  run time
   ===============  ========  ===========  ========
   ``tt_messages``  294,180   1,381,712    1 s
   ``tt_pipeline``  19,074    381,630      1 s
   ===============  ========  ===========  ========

The models found no fault in the protocol as specified. The rules that had to
be decided on the way (registered abort and stop, retry two cycles after the
write, data of a killed word discarded, run-on after a stop, the 16-slot
bound) are in the specification. The models hold no faults, so the
check-fail path (fail record, counts and ``TT_FAIL``) is not checked. The
remap and the column shift are left out, and a remap change appears only as
a reason to stop. With one macro the sweep order, ``TT_LO`` and ``TT_HI``,
passing over macros and the TARGET pass are left out. With one data bit an
engine write equals either D or ~D, and both cases are explored. Each model
was also run with planted protocol bugs (a late abort, a hold window that
ends before W2's acceptance, an abort that misses R1's cycle, a stop that
drops a word after W1), and each was found. Their cycle-by-cycle
counterexamples are the directed cases of the transparent tests.

JTAG test
---------

The JTAG test drives the TAP from OpenOCD over its remote_bitbang adapter.
Two ``cmb_top_small`` controllers are chained TDI to TDO, each with SRAM
models on its four macros and a fuse box model that answers zero words. The
job scheduler of each controller grants a quiesce request a cycle after it
rises, with no stream live.
Controller 0 is next to the adapter's TDI and runs POST on its own.
Controller 1 is next to TDO, waits for RELEASE and has one cell of macro 0
stuck at 1 (row 5, physical bit 9). A C++ harness around the Verilated design
serves the protocol on a free loopback port and runs five ``clk_i`` cycles
after every pin write, so TCK runs at one tenth of the engine clock. The
harness starts from a random register state. It fails the test on any design
or model error, after 120 s, or after 2,000,000 engine cycles.

The runner works out every expected value in the reference model, with the
same fault and register writes, and passes them to the OpenOCD script. The
script checks the following steps. Every poll ends after 64 scans.

.. table::

   ================================ =============================================
   step                             checked
   ================================ =============================================
   IDCODE of each controller        32'h1CB0_0001
   controller 0 under IJTAG         SIBs closed, status segment after POST
   controller 1 under IJTAG         SIBs closed, status segment at boot
   register accesses over the       BUSY polled low, ACC_ERR clear, captured
   access segment                   address, read data of ID and STATUS
   RELEASE, then March C- over      status segment at RUN_DONE, ``RUN_FAILS``,
   rows 2 to 13 of macros 0 and 2   ``CAP_INFO``, ``CAP_EXP0``, ``CAP_READ0``,
                                    ``MACRO_FAIL``, ``FAIL_CNT0``, ``EVENT``
   diagnostic snapshot              every field, once DIAG_PENDING reads low
   TRST                             SIBs closed, ``RUN_FAILS`` kept
   ================================ =============================================

``python3 dv/run_jtag.py`` builds the harness and runs the test, in Verilator
only, because the stimulus comes from OpenOCD over a socket. ``make test``
runs it. A run takes about 25 s with a clean build.

Proofs
------

``make formal`` runs every SymbiYosys proof in ``dv/formal``, and CI runs all
of them. Each property is written once as an immediate assertion or a
one-expression clocked assertion for the proof, and again as concurrent SVA
that the simulators run. An undecided proof, or one stopped by the time-out
of an hour a task, counts as a failure.
A proof by k-induction is unbounded. Its base case and induction step both run
to the depth given.

.. table::

   ======================== ============================================== ===================== ======
   proof                    property                                       engine, depth         CPU
   ======================== ============================================== ===================== ======
   ``collar_remap:prove``   8-word, 4-bit collar with remap entries that   abc pdr, unbounded    57 s
                            follow the repair rules: every logical row is
                            served by one physical location, and a read
                            returns the last write of its logical row
   ``collar_remap:cover``   rows served by spare 0 and 1, unmapped row     smtbmc, 12 steps      1 s
                            with both entries valid, column shift
   ``tt:safety``            8-word, 4-bit collar with the word engine and  smtbmc, k-induction,  3 s
                            free engine traffic: a read returns the last   k = 12
                            engine write, no engine write is lost
   ``tt:bound_clean``       with one idle slot in every 3 cycles on each   smtbmc, k-induction,  7 s
                            port (k = 3), each word ends within 15 cycles  k = 20
                            of the previous one when the engine does not
                            write the word under test
   ``tt:bound_aborts``      the same with any engine traffic, aborts       smtbmc, k-induction,  47 s
                            included: within 54 cycles                     k = 60
   ``tt:cover``,            both bounds reached exactly                    smtbmc, 60 and 24     25 s,
   ``tt:cover_clean``                                                      steps                 3 s
   ``tt:sweep``             the tester with four macros, free blocks,      smtbmc, k-induction,  1 s
                            TARGET_GO, SWEEP and ready, and free word      k = 12
                            engines: no start on a blocked macro or
                            under a stop, the pass start goes with the
                            start, a blocked macro under test has its
                            stop requested, and a pass is counted only
                            after a start on its macro
   ``tt:sweep_cover``       a block, a TARGET_GO and a SWEEP clear         smtbmc, 16 steps      1 s
                            between the pick and the start, and the end
                            of a pass
   ``bridge:safety``        every engine-side perform is of the latest     abc pdr, unbounded    37 s
                            launch with its fields, at most once, the
                            response taken is its own, every crossing
                            word is stable while it is taken, and a
                            status snapshot keeps RUN_DONE and RUN_FAIL
                            of one cycle
   ``bridge:reset``         the same with ``rst_ni`` pulses of any length  abc pdr, unbounded    43 s
                            at any engine edge: no hold register loads
                            while the TCK half may copy it or since the
                            last TCK edge before the copy
   ``bridge:live``          an access in flight ends within 32 TCK edges   abc pdr, unbounded    718 s
   ``bridge:cover``         launch, abort, snapshot and TRST cases         smtbmc, 60 steps      21 s
   ======================== ============================================== ===================== ======

The CPU times were taken from runs on a shared 8-core machine with a load
average of 6 to 30 from other work. The pdr proofs run without the anytime
schedule of pdr (option ``-l``), which otherwise gives up at growing time
limits and starts again.

The transparent proofs keep one row of the macro, the watched row. A read of
any other row returns free data, which covers every content that the other
rows can hold. Three invariants are proved with the properties and make them
inductive: a spare row that serves the watched row holds what the macro row
holds (the spare's write lands a cycle later), a read of the watched row that
is not written in the same cycle returns its content, and the holding register
holds the last engine write from W1 on. The induction depth of
``tt:bound_aborts`` is set above its bound of 54 cycles.

The bridge proofs assume that each reset lasts at least three edges of both
clocks with eight quiet edges of both clocks before the next reset, that
neither clock runs more than two edges while the other stands, and no
metastability. ``bridge:reset`` drops the first assumption for ``rst_ni``,
which after its first release falls and rises at any edge of ``clk_i``, so
that pulses of one cycle and pulses in the middle of the resynchronization
after the previous one are covered. On the bridge before the snapshot
handshake was made to arm on a request seen low, the same task gave a
counterexample of 57 steps. ``bridge:live`` answers every engine request in
the cycle after it is raised. Its harness is the full one. On the shared
machine the proof took 469 s of wall time without the anytime schedule and
1,545 s with it, and with the schedule it had taken 833 s on an idle machine.
Cuts of the harness were tried first and none proved faster: the live task
without the safety assertions (which ``bridge:safety`` proves with the answer
and both clocks free), with a 5-bit age bounded at 24 edges, and TCK never
running two edges without an engine clock edge with a bound of 16 edges.
k-induction fails on steps in which no clock moves. A cover run reached an age
of 22 TCK edges and no more within 80 steps.

Coverage
--------

``make coverage`` (``dv/run_coverage.py``) runs the top-level tests in
Verilator with line and branch coverage and the cover properties of
``dv/tb/cmb_cover.sv``, merges the data and measures the files under
``rtl/`` only. Exclusions, each with its reason, are listed in
``dv/coverage_waivers.txt``: assertion blocks, functions evaluated only at
elaboration and three case defaults that no state reaches. A missed target
or cover point is printed as MISSED. ``make coverage`` measures the memory
BIST, the logic BIST and the hub in turn with ``--strict``, and fails when any
of them has a line or branch figure under 90% or misses a cover point of its
test plan that ``dv/tests/known_cover_misses.txt`` does not accept. The list
gives each accepted miss with its reason, and a listed point that is hit also
fails the step until its line is deleted. The script also fails when a tool
or file is missing, a line of the data or of either list cannot be parsed, or
a test fails other than as a listed known failure. CI runs the top-level
Verilator tests only here. The figures of the last run are in the README's
measured results. The unit testbenches are not part of the figures.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate one-line test bugs of all three
blocks. ``draw.py`` drew the first 30 rows with ``shuf`` from a seeded random
source across the units in proportion to their lines of logic, 15 in control
logic and 15 in data logic, and picked each row's operator from a fixed list.
Later draws only add rows (two for the fault response, three each for the
repair manager and the scheduler after they were rewritten). ``run.py``
applies each row to a copy of the sources and runs the row's test, a unit
testbench or a list of top-level cases. A failing test, an RTL assertion or
the testbench's cycle watchdog kills a row. A build error or a wall-clock
time-out is no kill and fails the run. The logs of a killed row are cut to
their first megabyte, because a few faults flood theirs to more than a
gigabyte. A row whose line moved is followed to
its new line. ``make mutants`` runs every row of the table, and CI runs it
in the ``mutants`` step. No row has been drawn again and no row's old or new
text has been changed since it was committed. The only edits to rows are
line numbers that followed moved lines and the test column of rows m78, m80,
m82, m97 and m98 of the hub, which now names the cases that kill them.

A survivor is settled in one of three ways. The equivalence checker proves
it equal on its own unit from reset, with the unit's inputs free. A formal
proof listed in ``proofs.tsv`` proves it equal in its block: the proof runs
on the unmutated sources, holds a shadow of the mutated logic computed from
the design's own signals and asserts it equal to the original wherever the
design reads it, so that the mutated design behaves as the original in every
cycle. The runner accepts only an unbounded proof that ends with a pass.
Otherwise the row is waived with its reason in ``waivers.tsv``, at most two
in each block. A row listed in ``open.tsv`` is shown as a known issue and
does not fail the run. The list is empty. The runner prints each block's
counts after the rows.

Four rows of the memory BIST left the table when their lines changed: m21
(the read multiplexer moved into ``cmb_regs_read``), m28 and m32 (the March
engine's space flag and the fence decision were rewritten) and m17 (the
bridge's link flag became a TCK flop). Each is back as an extra row with the
fault of the row it restores on the line that now does that line's job. Rows
m99 (m17) and m100 (m21) keep their operators on the moved expressions. The
space flag now follows every run request, so m101 (m28) adds the software
term with the row's ``||`` and gives the old mutant's value. Unrepairable
results are now decided in the repair manager, where the negation that left
out repeated verdicts became the one that leaves out seeded lanes, so m102
(m32) drops that negation and runs against the repair manager's testbench.
All four are killed.

.. table::

   =========== ==== ====== =========== ======
   unit        rows killed equivalent  waived
   =========== ==== ====== =========== ======
   collar      4    4      0           0
   March       4    4      0           0
   access      9    7      1           1
   repair      5    5      0           0
   scheduler   5    4      1           0
   transparent 4    4      0           0
   analyzer    6    6      0           0
   fault       1    1      0           0
   =========== ==== ====== =========== ======

Row m19 (the bridge's response register loaded on ``||`` instead of ``&&``)
is proved equal by ``dv/mutants/proofs/m19.sby`` in the bridge harness, with
``rst_ni`` pulses of any length. The register file acknowledges only while
the request is valid and the TCK half reads the response only after that
acknowledge, so both versions hold the same word at every answer. Row m30 is
proved equivalent on its unit (``>=`` and ``>`` agree where the pointer can
reach the macro count).

Row m14 (the reset value of the bridge's diagnostic acknowledge) is the
block's one waiver. The mutated acknowledge lasts only until the engine half
first sees the diagnostic request low after its reset, while target-ready is
still low, so the TCK half never copies on it. Its one effect is that the
engine half's link echo falls one ``clk_i`` cycle later after a reset, which
can put off the link's return, and with it the fall of BUSY, the first
status snapshot and a pending diagnostic request, by about one TCK cycle.
The interface bounds none of these after a reset. The bridge's safety, reset
and liveness proofs pass on the mutated bridge, as do ``tb_access`` and seven
top-level cases that were run on it (``tap_diag_scans``, ``tap_run``,
``reset_tap_traffic``, ``reset_status_snapshot``, ``dr07_start_at_release``,
``trst_midrun`` and ``random_init``).

Netlist checks
--------------

``make netlist`` checks the synthesized netlist of ``cmb_top_small``, outside
CI. The small top is synthesized against the ASAP7 slow-corner RVT libraries
with registers kept in their polarity, and the netlist is proved equal to the
RTL by the equivalence checker. The netlist then runs in the simulator of
record with the kit's Verilog cell models and without specify blocks, so its
registers start unknown.

.. table::

   ==================== ========================================================
   check                pass condition
   ==================== ========================================================
   equivalence          the checker's verdict is equivalent and it exits 0; no
                        answer or a time-out (1,800 s) fails
   top-level cases      ``netlist_repair``, ``reset_small`` and ``tt_small``
                        pass on the netlist, with the testbench built with
                        ``CMB_NETLIST``
   reset from X         every control output is known in every cycle from the
                        second clock edge of the reset to 4,000 cycles after
                        its release
   ==================== ========================================================

Under ``CMB_NETLIST`` the top-level testbench instantiates ``cmb_top_small``
and leaves out the spare-row forces, the only references into the design. A
case that asks for a force fails. The cover points are not bound.

``dv/tb/tb_reset_x.sv`` holds every input but the resets at a fixed value,
runs ``clk_i`` and ``tck_i`` and pulses ``rst_ni`` and ``trst_ni`` together
for 16 cycles. Before the reset it fails if ``mem_ready_o``, ``fuse_req_o``
and ``pready_o`` are all known, which would mean the run did not start from
X. It checks ``mem_ready_o``, ``stream_fence_o``, ``mce_o``,
``job_retry_o``, ``irq_o``, ``qsc_req_o``, ``qsc_streams_o``,
``qsc_tables_o``, ``fuse_req_o``, ``pready_o``, ``pslverr_o``,
``prdata_o``, ``tdo_o``, ``tdo_oe_o`` and the chip selects and write
enables of every macro. It runs twice: with the fuse box silent, and with
``+fuse_answer``, which answers every fuse request with a blank word so that
POST runs over the macros and ``mem_ready_o`` rises within the 4,000 cycles.

The routed netlists of the layout, ``cmb_top_small`` and the history collar
``cmb_collar_hist``, are proved with the same script after the layout, each
against the RTL of its own file list. In the last run of ``make pnr`` both
were proved equal to the current RTL, ``cmb_top_small`` in 58 s and the
collar in 2 s. Routed netlists are not simulated by a make target.

Continuous integration
----------------------

``.ci/run`` installs the Debian packages that the tests use, checks that every
tool is present and calls ``make ci``. ``make ci`` (``dv/run_ci.py``) runs the
six steps in lanes side by side and gives each step a share of the cores
(``CI_JOBS``, all of them by default) as its job count. The steps do not
depend on each other, so a failing step does not stop its lane. In CI the
top-level tests run under the simulator of record in ``test`` and under
Verilator in ``coverage`` only, so each testbench is built once per
simulator. Within ``test`` the top-level suite and the unit suite under
Verilator take every job of the step and each of the shorter suites a
quarter.

.. table::

   ==== ================= ===================
   lane steps, in turn    jobs, 8 cores
   ==== ================= ===================
   1    lint, elab, test  4 (lint and elab 1)
   2    coverage          4
   3    formal            3
   4    mutants           1
   ==== ================= ===================

With six cores or more the lanes are as above, with the job counts scaled to
the cores. Below six cores two lanes run, one with lint, elab, test and
mutants and one with formal and coverage, each with half the cores. At the
end the runner prints every step with its lane, jobs, wall time and result,
and the closing line ``N passed, M failed``. That line adds up the last
closing line of each step (a step without one counts as one check). A step
that exits with an error fails the run, and every step exits with one when a
check cannot run or ends without a result.

The lanes were laid out from the parts below, each run alone with the job
count given on a shared 8-core machine whose load average from other work
was between 6 and 40. Its wall times are longer than on an idle machine
(``bridge:live`` with the anytime schedule took 1,545 s there against 833 s).
The whole of ``make ci`` was not timed there. On a clean clone on an idle
8-core machine ``.ci/run`` took 33 minutes 51 seconds, with ``test`` at
1,991 s, ``coverage`` at 1,658 s, ``formal`` at 1,060 s (``bridge:live``
873 s) and ``mutants`` at 368 s. Since the logic BIST joined the same steps,
a clean-clone ``.ci/run`` on the 8-core machine with little other work took
24 minutes 58 seconds, with ``test`` at 1,318 s, ``coverage`` at 1,033 s,
``formal`` at 1,498 s (``bridge:live`` 580 s, the logic BIST's proofs 811 s)
and ``mutants`` at 361 s, and a second one 28 minutes 41 seconds, with
``formal`` at 1,721 s. The logic BIST's own parts are given in its test
plan and in the README.

.. table::

   ========================================================== ==== ========= =========
   part (make target)                                         jobs wall      CPU
   ========================================================== ==== ========= =========
   ``lint``                                                   1    45 s      35 s
   ``elab``                                                   1    1 s       1 s
   ``test``, top-level suite under the simulator of record    1    1,333 s   1,759 s
   ``test``, unit suite under the simulator of record         1    57 s      49 s
   ``test``, unit suite under Verilator, first 6 of 16 builds 1    about     not taken
                                                                   40 min
   ``formal``, transparent proofs and covers                  2    83 s      90 s
   ``formal``, ``bridge:live``                                1    469 s     461 s
   ``formal``, the other bridge and the collar proofs         2    75 s      99 s
   ``formal``, all ten tasks                                  2    480 s     not taken
   ``mutants``, 35 rows, equivalence budget 300 s             1    484 s     607 s
   ``mutants``, row m30 alone, equivalence budget 15 minutes  1    134 s     516 s
   ``mutants``, whole table of 98 rows, five listed proofs    1    313 s     not taken
   ``coverage``, in an earlier CI run                         8    12 min    not taken
   ========================================================== ==== ========= =========

The top-level suites and the unit builds under Verilator make ``test`` and
``coverage`` the longest lanes, so they get most of the cores. The job counts
add up to more than the cores (12 on 8), so that a core freed by a lane that
ends early is used. The formal lane had two jobs until the whole mutation
table and a long TAP case joined CI. Two clean-clone runs then took 36 minutes
38 seconds and 36 minutes 56 seconds, with ``formal`` at 2,198 s and 2,217 s
as the longest lane, so it now has three. The top-level runners start the
cases marked ``LONG`` first, because ``tap_link_return``, the longest case
under Verilator at 486 s, had started late and ended the ``coverage`` lane.
``formal`` and ``mutants`` took about 12 and 8 minutes on
one job here, and the whole table of all three blocks later took 313 s on one
job with a load average of 4 to 5 from other work. The equivalence proof of a surviving mutant has a wall budget of
15 minutes, because the other lanes share the cores while it runs. With the
former 300 s the proof of m30 ran out of time in the run above, and it was
proved when run alone with the new budget.

Review cases
------------

The cases below were planned with the specification of the repair flow, the
quiesce handshake, slicing and the ECC-triggered tests. Each is built as the
top-level test named in the last column.

.. table::

   ============================================= ========================================= ====================
   case                                          expected                                  test
   ============================================= ========================================= ====================
   quiesce request timed out while the job       the request and its fields stay up until  ``qsc_timeout``,
   scheduler's acknowledge is on its way, then   the acknowledge, the grant is released    ``qsc_late_ack``
   a request for another group                   unused, the next request waits for the
                                                 acknowledge to fall
   quiesce acknowledge against a withdrawn       never taken as a grant                    ``qsc_late_ack``
   request, a late acknowledge, a time-out
   acknowledge that stays high after the         ``QSC_TIMEOUT`` set once, a waiting       ``qsc_ack_fall``
   request falls                                 software run ends as after a time-out,
                                                 no request until the acknowledge falls
   POST wave 1 finds a multi-bit fail in macro   the spare test finds spare row 0 bad,     ``repair_spare_bad``
   0, later waves rebind its lane                the re-analysis moves the row to spare
                                                 row 1
   transparent fail on a live stream, ECC        exactly one repair applied when the       ``repair_live``
   events and several sweeps before release      stream is released, no fence, no
                                                 machine-check error
   partial program in the store while a slice    the slice runs March C- and finds the     ``lock_slice``
   runs on a faulty table macro, software lock   fault, software's capture is untouched
   software start with a mask covering a live    that macro is not touched and is          ``sw_live_drop``
   stream                                        reported in ``DROPPED``, engine traffic
                                                 checks clean
   engine reset with ``post_en_i`` low, repairs  the restored repair and fence hold after  ``restore_release``
   and fences restored before RELEASE            RELEASE
   a fault in a spare row found by the spare     the spare's defect is recorded and the    ``repair_spare_bad``,
   test                                          other spare is used, or the macro is      ``unrep_classes``
                                                 unrepairable
   repair requested while a continued job holds  the repair stays pending, its lines       ``repair_live``
   live history                                  cover new fails, ECC tests of the macro
                                                 are held, it is applied at the first
                                                 boundary with the stream not live
   ECC thresholds and uncorrectable events       targeted transparent pass or March as     ``ecc_thresh``
                                                 specified, counters cleared
   slicing rotation                              tables, then each stream's history        ``slice_rotation``
                                                 macros in turn, live streams passed over
   ============================================= ========================================= ====================
