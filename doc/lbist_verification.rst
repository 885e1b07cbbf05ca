Logic BIST verification
=======================

The top-level tests check ``cmb_lbist_top`` with one engine segment model
per segment, a test-data ROM model, a job scheduler model and APB and TAP
drivers. The segment model stands in for the logic of the DEFLATE engine. It
has scan chains of unequal length, a capture function that mixes cells of
neighbouring chains, a source of unknown values, clamped outputs and
injectable faults. Every expected value comes from a reference model in
Python that implements the same segment definition and the interface
specification. A test case is a short Python file that builds the stimulus
and the expected values with the reference model, and the testbench executes
the stimulus and compares as it goes.

Engine segment model
--------------------

``dv/models/cmb_lbist_seg_model.sv`` models one segment. Its parameters are
the number of chains ``NC``, the longest chain ``L`` (``seg_len[s]``), the
segment index ``SEG`` and ``XCHAIN``, which is 1 for segment 0 and adds the
X chain.

.. table::

   ================ === ======== ================================================
   port             dir width    description
   ================ === ======== ================================================
   ``clk_i``        in  1        engine clock
   ``test_i``       in  1        ``seg_test_o[s]``
   ``clk_en_i``     in  1        ``seg_clk_en_o[s]``
   ``se_i``         in  1        ``seg_se_o[s]``
   ``xb_i``         in  1        ``seg_xb_o[s]``
   ``iso_i``        in  1        ``seg_iso_o[s]``
   ``rst_ni``       in  1        ``seg_rst_no[s]``
   ``eng_rst_ni``   in  1        the block's own ``rst_ni``, high when left open
   ``scan_in_i``    in  ``NC``   ``scan_in_o``
   ``scan_out_o``   out ``NC``   last cell of each chain, to ``scan_out_i[s]``
   ``func_out_o``   out 4        functional outputs behind the clamp
   ================ === ======== ================================================

Chains
~~~~~~

Cell ``i`` of chain ``c`` is written ``a[c][i]``. Cell 0 is next to the scan
input and the last cell drives ``scan_out_o[c]``. Chain ``c`` has

   ``n[c] = L - floor((c mod 4) * L / 8)``

cells, so chains 0, 4, 8 and so on have the longest length ``L`` and the
shortest chain has ``L - floor(3L/8)`` cells, at least one. For ``L`` of 8
the lengths are 8, 7, 6 and 5, and for ``L`` of 1 every chain has one cell.
In a segment with ``XCHAIN`` set, chain ``NC-1`` is the X chain and the
other ``F = NC-1`` chains are functional. Otherwise all ``F = NC`` chains
are functional. Segment 0 must have at least two chains.

Clocking and modes
~~~~~~~~~~~~~~~~~~

The cells are clocked by ``clk_i`` through a latch-based clock gate. The
latch is open while ``clk_i`` is low and holds ``clk_en_i`` when
``test_i`` is high and a one otherwise, so the enable of a cycle gates the
edge that ends it. Reset is asynchronous and takes priority over every mode.

.. table::

   ===================================== =========================================
   inputs at the edge                    every cell of the segment
   ===================================== =========================================
   ``rst_ni`` low                        cleared, and held clear
   ``test_i`` low                        takes a random value at every edge
                                         (functional state)
   ``test_i`` high, ``clk_en_i`` low     holds
   ``test_i``, ``clk_en_i``, ``se_i``    shifts (a strobe)
   high
   ``test_i`` and ``clk_en_i`` high,     takes its capture input (a capture
   ``se_i`` low                          pulse)
   ===================================== =========================================

The model draws the functional state of every cell when the segment
leaves functional mode and drives fresh random bits on its outputs at every
functional edge until then. This is the same at the ports and keeps the
free-running clock cheap in long simulations.

At a strobe cell 0 of chain ``c`` takes ``scan_in_i[c]`` and cell ``i``
takes cell ``i-1``. A bit shifted into chain ``c`` at strobe ``j`` is
sampled at its scan output at strobe ``j + n[c]``, so the unload of a chain
shorter than ``L`` ends with the first ``L - n[c]`` bits of the next load.

Capture function
~~~~~~~~~~~~~~~~

At a capture pulse every cell of a functional chain takes

   ``f[c][i] = a[c][i-1] XOR (a[c+][i] AND NOT a[c-][i+1])``

with ``c+ = (c+1) mod F`` and ``c- = (c+F-1) mod F``, both counted over the
functional chains. A cell position outside a chain reads 0, and
``a[c][-1]`` is the boundary input ``b[c]`` of chain ``c``. While ``xb_i``
is high the boundary input is the constant ``b[c] = c mod 2``. While
``xb_i`` is low it is a new random bit at every capture pulse, so a capture
without X-bounding gives a signature that the reference model cannot
predict. The function reads only the state before the pulse, and on chain
vectors it is one shift, one AND and one XOR per chain.

X chain
~~~~~~~

The X chain models a macro read that X-bounding does not cover. At every
capture pulse each of its cells takes an unknown value (``1'bx``) in a
4-state simulation and a random bit in a 2-state one, whatever ``xb_i``
says. It shifts, resets and takes functional state like any other chain. No
capture function reads it, so only the chain mask keeps it out of the
signature, and an entry for segment 0 must set mask bit ``NC-1``. The
reference model gives no signature for an entry that leaves the X chain
unmasked.

Outputs and checks
~~~~~~~~~~~~~~~~~~

Bit ``k`` of ``func_out_o`` is driven from the last cell of chain ``k mod F``
and is clamped to its safe value ``k mod 2`` while ``iso_i`` is high. The
model checks the controller's sequence at every edge of ``clk_i`` and raises
``$error`` with a sticky flag on each violation.

.. table::

   ================ =====================================================================
   flag             raised when
   ================ =====================================================================
   ``clamp_error``  ``iso_i`` is low while ``test_i`` is high, or while ``rst_ni`` is low
                    in the reset that follows a test
   ``reset_error``  ``iso_i`` falls while a cell holds test state, which is the case from
                    the first strobe or capture pulse of a test until ``rst_ni`` is low
   ``gate_error``   ``clk_en_i`` or ``se_i`` is high while ``test_i`` is low, or
                    ``clk_en_i`` is unknown while ``test_i`` is high
   ================ =====================================================================

The reset after a test lasts from the first edge with ``rst_ni`` low after
a strobe or capture pulse until ``rst_ni`` rises. A reset of the block drops
isolation, test mode and the segment reset in the same cycle, which the
specification allows. While ``eng_rst_ni`` is low the cells clear, the
checks stand down and the model forgets the test state it was tracking, so
the testbench connects the block's reset to it.

The model also counts the strobes (``strobes``) and capture pulses
(``captures``) since ``test_i`` last rose, and the tests seen (``tests``).
``clear_flags()`` clears the three flags.

Fault models
------------

A fault is set with ``set_fault(kind, chain, cell)`` and removed with
``clear_faults()``. Faults act in test mode only. A cell carries at most one
fault, and any number of cells can be faulty. The capture input of a cell
is its function value ``f[c][i]``, or the unknown value for the X chain.

.. table::

   ==== ============ ====================================================================
   code kind         behaviour
   ==== ============ ====================================================================
   0    ``cap_sa0``  the capture input is stuck at 0, so every capture pulse loads 0
   1    ``cap_sa1``  the capture input is stuck at 1
   2    ``cap_str``  slow to rise: at the second pulse of a launch-off-capture pair the
                     cell keeps its value when its capture input was 0 at the first pulse
                     and is 1 at the second
   3    ``cap_stf``  slow to fall: the same for a capture input going from 1 to 0
   4    ``scan_sa0`` the scan input of the cell is stuck at 0, so every strobe loads 0
                     into it (for cell 0 the chain's scan input)
   5    ``scan_sa1`` the scan input of the cell is stuck at 1
   ==== ============ ====================================================================

A transition fault needs two capture pulses in consecutive cycles, so an
entry with one capture pulse never detects it. A scan input fault corrupts
the load and the unload and is detected by almost every entry that leaves
its chain unmasked.

Reference model
---------------

``dv/model/cmb_lbist_model.py`` uses the Python standard library only. It
holds the three configurations of ``cmb_lbist_pkg``, the entry encoding,
the ROM image of a set of lists, the outcome rules and the cycle formulas
of the specification's "One test" table, and it runs one test of one entry
on the segment definition above. The phase shifter rows are computed from
the PRPG polynomial by raising ``x`` to ``c * 2^26`` modulo the polynomial,
independently of the generated table of the design.

A test is computed per pattern on whole chains. The stream of scan input
bits of chain ``c`` is bit 31 of the PRPG state advanced by ``c * 2^26``
steps, generated eight bits at a time. An unload of ``L`` strobes gives a
chain's last ``n[c]`` cells followed by the first ``L - n[c]`` bits of the
next load. Because the MISR is linear, a whole unload is compacted at
once. The unload stream of every unmasked chain is placed at the MISR input
bit ``c mod misr_w`` that the fold gives it, and the MISR advances by ``L``
steps with one polynomial remainder. The slower cycle-by-cycle form of the same test (strobe by strobe, with the
MISR stepped after each unload strobe) is kept in the model and compared
with the fast form by the self-checks. A full POST of the default
configuration with four patterns per entry takes well under a second.

.. table::

   ========================= =============================================================
   function                  result
   ========================= =============================================================
   ``run_test``              signature (``None`` when unknown), the dump slices of the last
                             unload with their indices, strobe and capture counts, and on
                             request every slice of every unload
   ``detects``               whether a fault changes the signature of an entry
   ``list_outcomes``         the outcome of every entry of a segment's list, as POST and
                             the slices walk it
   ``post``                  the outcomes, records and ``POST_RESULT`` of a POST over
                             every segment
   ``rom_image``             word address to data word for a set of lists
   ``test_cycles``           the cycles ``A``, ``B(p)``, ``E`` and the release relative to
                             ``I``, the pattern period and the load length
   ========================= =============================================================

``python3 dv/model/test_cmb_lbist_model.py`` runs the self-checks. They
include known answers worked out by hand from the specification for the
PRPG, the MISR and a segment of one cell, the primitivity of both
polynomials, the phase shifter rows against chain 0's sequence, the fold,
the mask and the fault kinds.

Tests
-----

The tests live in ``dv/tests/cases/lbist``, one file a test, and the JTAG
test in ``dv/jtag``.

.. table::

   ================================= ======================================================== =======
   test                              what it checks                                           config
   ================================= ======================================================== =======
   ``lbist_smoke``                   one software run from the entry registers                small
   ``lbist_post_pass``               POST on a fault-free engine passes every segment,        small
                                     ``POST_RESULT``, records, ``logic_ready_o``
   ``lbist_post_pass_mixed``         the same over segments of unequal length                 mixed
   ``lbist_post_fault``              a fault in each segment in turn fails exactly that       small
                                     segment, with ``lbist_err_o`` and ``eng_fence_o``
   ``lbist_post_full``               POST at full chain length, and a fault in the longest    default
                                     segment failing that segment only
   ``lbist_post_random``             POSTs over random lists with a random fault              mixed
   ``lbist_period``                  pattern period for ``D`` of 1, 2, 4 and 8 and both       small
                                     capture modes, strobes between captures, captures
   ``lbist_fixed_cost``              fixed cost in POST with back-to-back tests and in        default
                                     slices
   ``lbist_fixed_cost_short``        fixed cost at one pattern, ``D`` and ``G`` of 1, on      mixed
                                     chains of 1 to 64 cells
   ``lbist_random``                  random entries with and without one fault of a random    small
                                     kind and place, signature and verdict
   ``lbist_random_mixed``            the same with 40 chains over a 32-bit MISR               mixed
   ``lbist_random_start``            runs from a random start state of the block              small
   ``lbist_mixed_slices``            slices over segments of 9, 1, 23 and 64 cells with       mixed
                                     functional state before each slice
   ``lbist_slice_rotation``          rotation over enabled segments and their lists           mixed
   ``lbist_slice_live_skip``         a live segment is passed over                            mixed
   ``lbist_slice_all_live``          every enabled segment live, ``DEFER_CNT`` and            small
                                     ``EVENT.DEFER`` after eight in a row
   ``lbist_slice_live_at_ack``       a live flag changing around the acknowledge              small
   ``lbist_slice_timeout``           quiesce time-out and a late acknowledge                  small
   ``lbist_slice_timeout_edge``      an acknowledge around the expiring cycle of the          small
                                     time-out, and a time-out of zero
   ``lbist_slice_sw_deferred``       software runs against no acknowledge and against a live  small
                                     segment end DEFERRED with the record untouched
   ``lbist_slice_sw_priority``       a software run served before a due slice, ``SEG_EN``     mixed
                                     taken at the acknowledge
   ``lbist_slice_not_run_defer``     a NOT_RUN slice ends a run of deferrals                  small
   ``lbist_slice_defer_saturate``    ``DEFER_CNT`` saturating in both fields while the        small
                                     events go on
   ``lbist_slice_results_meet``      a time-out or abort of a waiting software run decided    small
                                     around the cycle of a slice's result, neither lost
   ``lbist_dump_no_reads``           a dump run that nobody reads holds its window            small
   ``lbist_dump_slow_reads``         slow reads at every ``D``                                small
   ``lbist_dump_abort``              aborts while stalled                                     small
   ``lbist_dump_wide``               chains 32 to 39 in ``DUMP1``                             mixed
   ``lbist_dump_long_chain``         every index of a 1024-cell chain                         default
   ``lbist_dump_tap_trst``           TRST at every TCK phase of a dump read through the TAP   small
   ``lbist_error_rom_word``          a ROM error on each word, in runs, slices and POST       small
   ``lbist_error_illegal_entry``     each kind of illegal entry and an empty list             small
   ``lbist_error_raise_again``       FAIL with the errors cleared, and a clear in the         small
                                     deciding cycle
   ``lbist_error_abort_steps``       an abort at each step of a test                          small
   ``lbist_error_abort_sweep``       an abort moved one cycle at a time from the acknowledge  small
                                     into the load
   ``lbist_error_abort_every_cycle`` an abort in every cycle of a test for two dividers and   small
                                     both capture modes
   ``lbist_error_refused``           refused starts and writes over APB and the TAP           small
   ``lbist_error_starts_meet``       APB and TAP starts that meet                             small
   ``lbist_refuse_post_end``         START and ``STATUS`` at each cycle from three before to  small
                                     three after the rise of ``logic_ready_o``, at the end of
                                     a POST by a test and by a NOT_RUN, and in cycles 1 to 3
                                     after a release without POST
   ``lbist_refuse_run_end``          START, ``RUN_CFG``, ``ENTRY1``, ABORT, ``STATUS`` and    small
                                     ``RUN_STATUS`` at each cycle around the end of a
                                     software run that ends PASS, NOT_RUN, ABORTED, DEFERRED
                                     for a live segment and DEFERRED for a time-out
   ``lbist_refuse_dump_end``         the same and ``DUMP_BUSY`` around the end of a dump run  mixed
                                     emptied before its release and of one ended by its last
                                     pop, and ``DUMP_POP`` at each cycle around the first
                                     slice
   ``lbist_defer_slice_end``         START, ``RUN_CFG``, ``STATUS`` and ``EVENT`` at each     small
                                     cycle around the end of a slice's window
   ``lbist_reset_mid_test``          ``rst_ni`` at each step of a test                        small
   ``lbist_reset_trst_mid_test``     TRST at each step of a test, the run carries on          small
   ``lbist_reset_mid_traffic``       ``rst_ni`` across APB and TAP accesses in flight         small
   ``lbist_reset_first_access``      an access in the first cycle after each reset            small
   ``lbist_xstate``                  a 4-state run with the X chain masked, no unknown value  small
                                     on an unmasked scan output or on any output after reset
   JTAG test                         OpenOCD over ``remote_bitbang`` runs a test through the  small
                                     TAP and reads the status, the signature and a dump slice
   ================================= ======================================================== =======

The four cases above place one transfer at a chosen cycle from a port event:
the rise of ``logic_ready_o``, the fall of ``qsc_req_o`` that follows the
decision of a run or a slice, the rise of ``qsc_ack_i`` for a window that is
given back, or the rise of ``seg_iso_o``. For a time-out the event is the cycle
that the specification counts from the START. A first pass over the stimulus finds the cycle of the event,
counted from the release of ``rst_ni`` or from the first access cycle of a
transfer, and every later pass repeats the same stimulus up to a transfer
whose first access cycle is the event's cycle plus the offset. Each offset
takes one pass for a ``STATUS`` read and one for each command. A read is taken
to show the registers as they stand in the first cycle of its access phase,
at whose end a write acts. Where the specification gives the cycle of the
change, the ``STATUS``, ``RUN_STATUS`` and ``EVENT`` reads are checked
against it. A command is then checked against the read of the same offset: it
is refused exactly while that read shows a refusing condition, and taken and
carried out, with the reference model's outcome and signature, from the first
offset at which it does not. ``DUMP_POP`` pops exactly when ``DUMP_INFO`` at
the same offset shows ``VALID``. Each sweep across a refusal must see both
outcomes.

A transfer from the APB port can follow another in the third cycle after the
first acts at the earliest, so the cycles just after a START and just after
the last pop of a dump run are not reached. The end of a run by its last pop
is therefore checked from the third cycle after the pop on, where
``STATUS.RUN_BUSY`` and ``STATUS.DUMP_BUSY`` must both read clear, and the
cycle in which they fall together is not checked. At the end of the dump run
emptied before its release, ``DUMP_BUSY`` must read clear from the cycle in
which ``seg_iso_o`` falls and the run is decided, one cycle before
``RUN_BUSY``. No case empties the FIFO by a pop that acts around the last
cycle in which ``seg_iso_o`` is high, where the fall of ``DUMP_BUSY`` moves
from the one rule to the other, because the ``STATUS`` read that would show
it comes too soon after the pop. The cycle in which a bridge access reaches
the register file is not specified, so no transfer is placed through the TAP.

An ABORT acts in the cycle of its ``pready_o``, the cycle after the one that
its offset names. One that acts while a run waits for its window, in the
cycle of its acknowledge or in the cycle in which its time-out expires must
give ABORTED, with ``EVENT.ABORTED`` and no record. One that acts in the
cycle after an acknowledge that found the segment live must be ignored, and
the run ends DEFERRED. Every abort that acts after the deciding cycle, or
past the last strobe of a run that ends PASS, must be ignored as well.

The testbench measures from the ports the period of every pattern, the
strobes between capture groups, the captures of every test, the fixed cost
of every test and that at most one segment is in test. It prints the
measured figures as ``MEASURE <name> <value> <limit>`` lines. The segment
model's flags fail the test that raised them.

Cover points
------------

The following must be seen in a passing suite:

* every outcome (PASS, FAIL, NOT_RUN, ABORTED and DEFERRED), each from every
  origin that can produce it;
* each divider ``D`` of 1, 2, 4 and 8 with one and with two capture pulses,
  and gaps of 1 and 7;
* each fault kind detected, and a transition fault missed by an entry with
  one capture pulse;
* a chain mask that removes the X chain, a mask of chains above 31, and a
  fold of more chains than MISR inputs;
* a segment with chains of one cell;
* a dump unload stalled by a full FIFO at every ``D``, and a dump run that
  holds its window until the last pop;
* an abort at each step of the "Aborts" table;
* each quiesce outcome: a grant used, a grant given back because every
  enabled segment is live, a time-out, an acknowledge after a time-out
  released unused, and an acknowledge in the cycle in which the time-out
  expires;
* eight deferrals in a row and the restart of the run of eight;
* a FAIL or NOT_RUN decided in the cycle in which software clears ``ERR``;
* ``rst_ni`` at each step of a test and during POST, and TRST at each TCK
  phase of a dump read.

Proofs
------

The proofs of the logic BIST run the whole of ``cmb_lbist_top`` in the small
configuration (two segments of four chains, longest chains 8 and 5, ``R`` of
4, a dump FIFO of four entries) under SymbiYosys. The harness
``dv/formal/lbist/lbist_fv.sv`` drives the ports and the checker
``dv/tb/cmb_lbist_props.sv`` states the properties. The checker is bound into
``cmb_lbist_top`` in every top-level test as concurrent SVA, and the proofs
compile it with ``FORMAL`` defined, which gives each property as one immediate
assertion. A proof task selects its assertions with ``LBIST_CHECK``.

The checker takes its reference from the ports and the register contents
only: the ROM words of the entry in use, the entry registers, ``RUN_CFG``,
``RUN_STATUS.BUSY``, ``STATUS.SLICE_BUSY``, the MISR state (``RUN_SIG``), the
head of the dump FIFO (``DUMP_INFO``, ``DUMP0``) and the START, ABORT and POP
commands as they act.

The harness assumes the following environment:

* ``rst_ni`` is low in the first cycle only, and the strap is constant;
* the TAP is held in reset;
* the ROM answers every request once, in order, one to four cycles after it,
  with a free error flag and free data, except that word 0 has ``P`` of at
  most 2, ``G`` of at most 2, ``D`` of at most 2 and its unused bits zero, and
  the seed is not zero;
* APB transfers follow the protocol, and writes go to ``CTRL``, ``RUN_CFG``,
  ``EVENT``, ``SLICE_PERIOD`` (at most 15), ``QSC_TIMEOUT`` (at most 7),
  ``SEG_EN``, ``ENTRY0`` to ``ENTRY2`` (word 0 with the limits of the ROM) and
  ``DUMP_POP``;
* the job scheduler keeps the four-phase protocol with free timing, and
  ``seg_live_i`` and ``scan_out_i`` are free.

.. table::

   ===================== ======================================================= ==================== ======
   proof                 property                                                engine, depth        time
   ===================== ======================================================= ==================== ======
   ``lbist:segment``     at most one segment isolated and in test mode,          abc pdr, unbounded   10 s
                         ``seg_clk_en_o`` and ``seg_se_o`` only in test mode,
                         ``seg_xb_o`` equals ``seg_iso_o``, no segment in reset
                         outside a test after POST, test mode only under
                         isolation
   ``lbist:handshake``   a request rises only after the acknowledge was seen     abc pdr, unbounded   4 s
                         low, and is never withdrawn before its acknowledge
   ``lbist:post``        POST only (software silent): isolation through the      abc bmc3, 60 steps   224 s
                         reset after a test, release only after a reset that
                         follows the last test clock, exactly ``L`` strobes
                         before every capture and at the end, ``C`` pulses
                         per capture and ``P`` captures per test, the MISR
                         equal to a reference that takes the masked, folded
                         slice of every unload strobe and nothing else, no
                         window returned with a segment isolated, no segment
                         out of functional mode after POST without the
                         acknowledge
   ``lbist:run``         the same with POST off and free software: software      abc bmc3, 45 steps   257 s
                         runs from the ROM and the entry registers, slices,
                         aborts, time-outs, and the window bound
   ``lbist:abort``       after an abort the run ends within the abort bound      abc bmc3, 45 steps   130 s
   ``lbist:dump``        software runs of dump entries only, ``P``, ``G`` and    abc bmc3, 44 steps   173 s
                         ``D`` of 1: the FIFO never holds more than its depth,
                         and its head equals a reference FIFO of the slices and
                         indices of the last unload, popped by the pops
   ``lbist:cover``       the dump set-up reaches a window, an abort under        smtbmc, 50 steps     164 s
                         isolation, a capture, the end of a test, a full FIFO,
                         the release and a pop of index 3
   ===================== ======================================================= ==================== ======

The window bound is ``P*(L*D+2G+C) + L*D + 2G + 64`` cycles from the first
cycle in which the acknowledge is high to the fall of the request, for every
window of a slice or a software run that is not a dump run, with ``P``, ``D``,
``G`` and ``C`` of the entry fetched in that window (or of the entry
registers) and ``L`` of its segment. The abort bound is
``max(2G + C + D + R + 4, 12)`` cycles from the cycle in which an abort acts
until ``RUN_STATUS.BUSY`` has fallen and the window is released, also for a
dump run stalled in its unload. Both bounds are checked only while the ROM has
answered within four cycles, as the fixed cost of a test assumes. POST is
bounded by the sum of the bounds of the entries that it fetches, counted from
the release of ``rst_ni`` to the rise of ``logic_ready_o``.

The unbounded proofs use pdr without its anytime schedule. Isolation through
the reset, the release rule, the pattern shape, the MISR, the dump FIFO, the
window of a test and both run-time bounds did not finish under pdr on the
whole block (isolation through the reset, the release rule and the window of
a test were tried for five minutes, the others for two), so they are
bounded. A test of POST ends with the fall of its isolation at step 43, a
software run reaches its first capture at step 31 and the dump FIFO is full at
step 41, so the depths reach one whole test and the first stalls and pops of a
dump unload, but not a second pattern of a software run.

Mutants
-------

Thirty one-line faults of the logic BIST, rows ``m39`` to ``m68`` of the one
mutation table (``dv/mutants/mutants.tsv``), were drawn with
``dv/mutants/draw.py`` over its units in proportion to their logic lines,
half of them in control logic: one in the PRPG, one in the MISR, four in the
sequencer and dump FIFO, eight in the run control, six in the scheduler and
ten in the register file and access. Each is applied to a copy of the
sources and run against its test, which is the unit testbench of the
datapath (``tb_lbist_seq``), the unit testbench of the run control and
scheduler (``tb_lbist_ctrl``) or a list of top-level cases. The first run
left five survivors. Two of them (``m58``, ``m60``) are caught by top-level
cases that read ``STATUS`` and ``POST_RESULT``, and their rows name those
cases. Two more (``m45``, ``m49``) break invariants that two assertions now
state in the RTL: a test that reaches the compare was isolated, and the
status snapshot's armed and acknowledged states exclude each other. The row
of ``m49`` names the dump cases in which its fault shows. The fifth,
``m55``, the reset value of the register file's response error, was first
waived, because every access overwrites it before it is seen. It is now
proved equal in the block by ``dv/mutants/proofs/m55.sby``: the register
drives only the bridge's response input, which the bridge samples only on an
acknowledge, and every acknowledge comes from an access that loads the
register in the same edge. The proof takes the whole ``cmb_lbist_top`` with
every input free, both clocks and both resets included, and assumes only
that ``rst_ni`` is low until the first ``clk_i`` edge. ``m68``, an
elaboration check, is proved equivalent on its unit. All 30 rows run in CI,
with 28 killed, two proved equivalent and none waived. The table
was first run before it was committed, and no row was removed or drawn
again after that run.

Running
-------

The runner generates the stimulus of every case and runs the cases in
parallel::

   python3 dv/run_lbist_tests.py --sim verilator
   python3 dv/run_lbist_tests.py --sim sim --sim-cmd "CMD" --sim-random "OPTIONS"

``CMD`` and ``OPTIONS`` are the simulator's command template and its random
start options, taken from the make variables of the tool folder. Under
Verilator one build is made per configuration. Cases are named on the
command line to run a subset, and the runner closes with ``N passed, M
failed``. ``python3 dv/run_lbist_jtag.py`` runs the JTAG test and
``python3 dv/model/test_cmb_lbist_model.py`` the model's self-checks.
``make test`` runs all of them together with the memory BIST's tests. The
model also prints the signature of one test from the command line::

   python3 dv/model/cmb_lbist_model.py --cfg small --seg 0 --seed 0x1234 --patterns 4 --dump

Not checked
-----------

The segment model is a stand-in, so the tests say nothing of the fault
coverage of the real engine or of its scan chains. The clock gate is
modelled at the cycle level, so glitches and the hold time of the gate's
latch are not checked. A signature with the X chain unmasked is unknown and
is not checked. The length of a dump unload depends on the reads, so a dump
run is checked for its strobes, its slices and the cycles that follow its
last strobe, but not for the spacing of the strobes of its last unload. The
TAP side is checked through register values and the status segment, and the
synchronizers are not checked for metastability.
