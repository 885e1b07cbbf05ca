Hub verification
================

The top-level tests check ``cmb_hub_top`` in its default and small
configurations against the specification "Test-access and repair-data hub:
interface". The hub is surrounded by models of what sits around it in a
chiplet: TAPs behind the link ports, memory BIST engines on the engine bus and
the fuse ports, a fuse array, and APB and TAP drivers. Every expected value
comes from a transaction-level reference model written from the
specification alone. A test case is a short Python file. It builds the
stimulus with the model, which fills in the expected result of every read,
and the testbench executes the stimulus and compares as it goes.

Reference model
---------------

``dv/model/cmb_hub_model.py`` and ``dv/model/cmb_hub_scan.py`` use the Python
standard library only.

``cmb_hub_model.py`` holds the two configurations, the register map and the
record format. It classifies fuse pairs, loads an image into the store,
follows PROGRAM record by record with every fuse read and program that it
makes, runs a collect over engine models with their ``STATUS``, ``REPAIRm``
and ``ORIGINm`` words, answers fuse requests and applies the register rules,
refusals included. It keeps DIRTY, HELD and ``UNREP`` per word and the
events, ``irq_o`` and ``hub_err_o``. The CRC of a record is computed both bit
by bit and by a byte table, from the polynomial and initial value of the
section "Fuse records", and the self-checks compare the two. The model also
draws random images with pairs of every class and cut records, and
``Traffic`` drives random transactions of every kind through a case with the
expected value of each.

``cmb_hub_scan.py`` follows the host TAP, the HUBNET register, the pending
and effective links and every port TAP TCK cycle by TCK cycle. A cycle starts
at a falling edge, where the host drives TMS and TDI, and ends at the rising
edge that samples them. A bit that the specification leaves open is unknown
in the model and masked in the expected TDO.

``python3 dv/model/test_cmb_hub_model.py`` and ``python3
dv/model/test_cmb_hub_scan.py`` run the self-checks, among them a power-good
pulse with TCK stopped, a refusal at the second edge and a flag set in the
cycle of its capture.

Testbench and models
--------------------

``dv/tb/tb_hub_top.sv`` holds one hub, the small one under ``HUB_SMALL``. It
reads the stimulus named by ``+stim=``, stops a hung test with a cycle
watchdog (``+max_cycles=``) and ends with ``TEST <name> PASS`` or ``TEST
<name> FAIL: <reason>``. Beside the stimulus checks it fails on any unknown
output once both resets have been low, on ``pready_o`` or a fuse request
while ``rst_ni`` is low, on a fuse read and program request together, on a
fuse acknowledge without a request taken, on an error answer with data other
than zero and on an engine bus transfer that breaks the APB protocol or waits
on an engine in reset. ``dv/tb/tb_hub_post.sv`` replaces engine 0's model
with ``cmb_top`` and its own TAP on port 0.

.. table::

   ================================= ============================================================
   model                             behaviour
   ================================= ============================================================
   ``cmb_hub_tap_model``             a TAP of any IR length and IDCODE behind one link port, with
                                     its own power good, that fails when it leaves Run-Test/Idle
                                     while the hub must hold it parked and counts its resets
   ``cmb_hub_eng_model``             the memory BIST's APB slave as the collector reads it, with
                                     wait states, ``PSLVERR`` on chosen offsets and ``pready_o`` low
                                     in reset, and a fuse-port requester that loads the 24 macros
                                     as the memory BIST does and records each answer and its
                                     latency, and that also places single requests of any macro
                                     index, a set number of cycles after a read of a chosen offset
                                     or after a command, held high across an engine reset
   ``cmb_hub_fuse_array``            program by OR, with bits that never blow, extra bits that
                                     blow, read and program errors by word and count, random
                                     latencies, and an image frozen after a set number of program
                                     steps
   ================================= ============================================================

Tests
-----

The cases live in ``dv/tests/cases/hub``, one file a case, and the OpenOCD
test in ``dv/jtag``. A case runs on the default configuration unless it names
the small one.

.. table::

   ===== ======================= ==================================== ==============================================
   group name                    case                                 what it checks
   ===== ======================= ==================================== ==============================================
   1     power-on load           ``hub_load_full_array``              a full array answered in 4 cycles, every
                                                                      engine requesting at once
                                 ``hub_load_small_engines_early``     small, engines that request before the load
                                                                      and long after it
   2     JTAG                    ``hub_jtag_host_registers``          IDCODE at reset, BYPASS for other codes, HUBNET
                                                                      with both SIBs closed, a Pause-DR mid-scan
                                 ``hub_jtag_link_subsets``            IR capture, IDCODEs and data registers of
                                                                      subsets of linked ports, LINK as captured
                                 ``hub_jtag_link_states``             pending links held through every other state
                                                                      and taken at the first falling edge in
                                                                      Run-Test/Idle, dropped by Test-Logic-Reset
                                 ``hub_jtag_link_refused``            a port without power good refused, power good
                                                                      rising one edge too late and in time, a fall
                                                                      that meets the link
                                 ``hub_jtag_power_good_short``        a 3 ns power-good pulse with TCK running, on a
                                                                      linked port, a parked port and mid-scan
                                 ``hub_jtag_power_good_stopped``      a 3 ns pulse and a longer low with TCK stopped
                                 ``hub_jtag_reset_tms``               Test-Logic-Reset by TMS from several states
                                 ``hub_jtag_reset_trst``              TRST mid-scan, in Shift-IR and before
                                                                      Run-Test/Idle
                                 ``hub_jtag_access_root``             register accesses through the access segment,
                                                                      the status segment, a refused access
   3     hierarchy               ``hub_jtag_child_idcodes``           IDCODEs and data registers two levels deep,
                                                                      the root's reset reaching the child's ports
                                 ``hub_jtag_child_access``            the child's registers through both access
                                                                      segments
                                 ``hub_jtag_child_power_good``        a pulse on a child port, and the child hub
                                                                      losing power good with TCK stopped
   4     records                 ``hub_records_classes``              small, every pair class, each reason for a
                                                                      bad pair, read errors on each word of a pair
                                 ``hub_records_cut``                  small, a record cut after each program step,
                                                                      one whose repair word has the CRC of zero
                                 ``hub_records_error_end``            small, read errors on the pair after the last
                                                                      record in one load and not the next
                                 ``hub_records_random``               random images with read errors, loaded twice
   5     PROGRAM                 ``hub_program_dirty_random``         random DIRTY sets from field repairs and
                                                                      window writes, then a reload
                                 ``hub_program_failures``             a bit that never blows, program and read
                                                                      errors, an extra bit, pass-over, VOID and
                                                                      retry, a second failure
                                 ``hub_program_full``                 small, an array that fills, also on a retry,
                                                                      and commands with nothing to do
                                 ``hub_program_abort``                ABORT idle, during a record and during its
                                                                      second attempt
                                 ``hub_program_restore_image``        a restored image and one field repair
                                                                      append one record
   6     COLLECT                 ``hub_collect_field_repairs``        field repairs, PENDING, UNREPAIRABLE, an
                                                                      unchanged word, an engine not ready
                                 ``hub_collect_full_eight``           every macro of eight engines written
                                 ``hub_collect_parity_held``          a parity error served with ``fuse_err``,
                                                                      the held word left alone, PROGRAM, RELOAD
                                 ``hub_collect_pslverr``              ``PSLVERR`` on a macro read and on ``STATUS``
                                 ``hub_collect_engine_reset``         an engine reset during a macro read and
                                                                      during ``STATUS``
                                 ``hub_collect_restore_periodic``     a window restore beside periodic collects
                                 ``hub_collect_random_rounds``,       random rounds of field repairs, errors and
                                 ``hub_collect_random_small``         masks, with PROGRAM and a reload every third
                                                                      round
                                 ``hub_cover_collect_abort``          ABORT during a collect
                                 ``hub_cover_collect_periodic_wait``  a periodic collect falling due during PROGRAM
                                 ``hub_collect_stale_after_reload``   an engine's stale word left out after a
                                                                      RELOAD mends a parity error, beside a field
                                                                      repair of the same engine
                                 ``hub_collect_period_reload``        the period counted only while
                                                                      ``repair_ready_o`` is high, across a RELOAD
                                 ``hub_collect_reset_store_wait``     an engine reset walked over the reads and
                                                                      store waits of a collect, the store kept busy
                                                                      by fuse requests
                                 ``hub_collect_word_traffic``         collects of one engine with 0 to 20 wait
                                                                      states while the store answers the other
                                                                      engines and window reads with other words
   7     pass-through            ``hub_pass_beside_collect``          pass-through with the bus free and beside a
                                                                      collect of every engine
                                 ``hub_pass_engine_reset``            an engine held in reset and one reset during
                                                                      its transfer
   8     registers               ``hub_regs_events_irq``              field widths, events, ``irq_o``, ``hub_err_o``
                                                                      and ``ERR``, a window write over a parity
                                                                      error
                                 ``hub_regs_refusals``                every refusal rule, during a collect, a
                                                                      RELOAD and the load after ``rst_ni``
                                 ``hub_regs_restore_one_repair``      an unchanged image written back with one
                                                                      field repair
                                 ``hub_cover_event_clear_raise``      COLLECT_DONE cleared as collects end
                                 ``hub_regs_periodic_status``         PERIODIC and CMD 1 in a periodic collect,
                                                                      PERIODIC clear in a COLLECT from ``CTRL``
                                 ``hub_regs_window_write_bound``      store window writes while every engine loads
                                 ``hub_regs_bridge_refusals``         the refusal rules through the bridge: writes to
                                                                      read-only registers, ``CTRL`` values, commands
                                                                      and window accesses during a collect and a
                                                                      RELOAD
                                 ``hub_regs_apb_bridge_meet``         an APB COLLECT walked over a bridge ABORT one
                                                                      cycle a step, one step meeting it
                                 ``hub_regs_window_behind_bridge``    an APB window write walked over a bridge
                                                                      COLLECT one cycle a step while the other
                                                                      engines load
                                 ``hub_regs_bridge_command_start``    an APB PROGRAM with nothing dirty walked over
                                                                      a bridge COLLECT and window write, an APB
                                                                      RELOAD over a bridge window read and an APB
                                                                      COLLECT over a bridge RELOAD
   9     resets                  ``hub_reset_rst_mid_traffic``        ``rst_ni`` during a collect and an APB
                                                                      transfer, accesses in the first cycle after
                                 ``hub_reset_trst_mid_traffic``       ``trst_ni`` during a collect and a scan
                                 ``hub_reset_engine_mid_traffic``     engine resets with answers in flight and
                                                                      during a pass-through
                                 ``hub_reset_during_program``         ``rst_ni`` after each program step, then the
                                                                      load and a PROGRAM over the cut pair
                                 ``hub_reset_during_load``            ``rst_ni`` in the store clear and the fuse
                                                                      reads of the load and during a RELOAD, with
                                                                      the engines' requests waiting
                                 ``hub_reset_trst_bridge``            a TRST pulse walked over a bridge COLLECT,
                                                                      APB reads across the release of ``trst_ni``
                                 ``hub_reset_engine_first_cycle``     a fuse request held across an engine reset,
                                                                      taken in the first cycle after it
   10    random                  ``hub_random_traffic_default``,      random transactions of every kind against the
                                 ``hub_random_traffic_small``         model on fixed seeds
                                 ``hub_random_faults_default``,       the same with fuse faults and store parity
                                 ``hub_random_faults_small``          errors
                                 ``hub_random_busy_default``,         the same with accesses refused while a
                                 ``hub_random_busy_small``            command runs
   11    system                  ``hub_system_field_repair``,         a field repair collected, programmed and served
                                 ``hub_system_power_good``            back, power good lost with TCK stopped
   12    memory BIST POST        ``hub_post_mbist_seven_engines``     the memory BIST's POST fed by the hub beside
                                                                      seven engine models, then a collect over it
   13    OpenOCD                 ``hub_openocd``                      OpenOCD over ``remote_bitbang`` links a port
                                                                      through HUBNET and reads its IDCODE and the
                                                                      hub's
   14    outputs after reset     ``hub_xcheck_outputs_known``         every output known in every cycle under
                                                                      traffic of every kind
                                 ``hub_xcheck_random_start``          every register at its reset value after a
                                                                      start from random flop values
   15    fuse ports              ``hub_serve_macro_range``            requests for macros 24 to 31, answered with
                                                                      ``fuse_err`` in the next cycle and no flag
                                                                      changed
                                 ``hub_serve_collect_meet``           a fuse request walked over the collector's
                                                                      write of its word one cycle a step
                                 ``hub_serve_window_meet``            a fuse request walked over a store window
                                                                      write of its word one cycle a step
   16    refusal boundaries      ``hub_refuse_load_end``              commands and window accesses at each cycle
                                                                      from three before to two after the rise of
                                                                      ``repair_ready_o``, after ``rst_ni`` and
                                                                      after a RELOAD
                                 ``hub_refuse_command_end``           the same around the DONE event of a COLLECT
                                                                      and of a PROGRAM
                                 ``hub_refuse_periodic_due``          commands and window writes at each cycle
                                                                      around the cycle in which a periodic collect
                                                                      falls due
                                 ``hub_load_done_at_ready``           ``LOAD_DONE`` with ``repair_ready_o`` after
                                                                      ``rst_ni`` and after a RELOAD
                                 ``hub_refuse_command_start``         commands and window accesses from the first
                                                                      cycle after the release of ``rst_ni`` and
                                                                      after the write of a RELOAD and of a PROGRAM
                                                                      with nothing dirty, into a full array and of
                                                                      a word with a parity error
                                 ``hub_refuse_periodic_reload``       a RELOAD at each cycle around the cycle in
                                                                      which a periodic collect falls due
   ===== ======================= ==================================== ==============================================

The JTAG and hierarchy cases run on ``dv/tb/tb_hub_jtag.sv``, the latter
with ``HUB_CHILD`` defined, which places a second hub behind the root's child
port. The scan model builds their TMS and TDI vectors with the expected TDO,
and ``port_ready_i`` pulses are placed in time, with TCK running or stopped.
The OpenOCD test builds ``dv/jtag/tb_hub_ocd.sv`` under Verilator and drives
it from ``dv/jtag/hub_test.tcl``.

Group 11 runs on ``dv/tb/tb_hub_system.sv``, which connects a root hub, a
child hub, ``cmb_top_small`` and the logic BIST at its small configuration.
``hub_system_field_repair`` collects, programs and serves back a field repair
from the fuses, and ``hub_system_power_good`` takes power good from the memory
BIST's TAP while TCK is stopped. Groups 2 and 3 also have random link
operations (``hub_jtag_random_ops``, ``hub_jtag_child_random_ops``), a flag set
in the cycle of its own capture (``hub_jtag_flag_at_capture``) and power good
held low across the edge that would link a port (``hub_jtag_refused_held``),
and the cover cases ``hub_cover_collect_abort``,
``hub_cover_collect_periodic_wait`` and ``hub_cover_event_clear_raise`` aim
at three cover points.

Several cases walk two requests over each other one step at a time, because
the specification gives the order of requests that meet in one cycle but not
the cycle in which a fuse request or a bridge access reaches the store or the
register file. In ``hub_serve_collect_meet`` and ``hub_serve_window_meet``
each step's answer must be the word from before or after the write, whole,
and the outcomes must follow each other in time order. The step whose store
read comes last before the write must end with HELD set, and a new word
must end with HELD clear. A window write also sets HELD itself, so every step
with the old word ends with HELD set there. ``hub_regs_apb_bridge_meet`` tells
the order of each step from engine 0's reads: one when the COLLECT is taken
first and the ABORT then ends it after the ``STATUS`` read, and 49 when the
ABORT comes first and is ignored. An APB access served first must answer with
its one wait state. The testbench reads the register file's request lines to
find the step in which the two met, and that step must have been served APB
first. In ``hub_regs_window_behind_bridge`` a window write taken first keeps
its word, which the COLLECT after it leaves because the write set HELD, and a
window write after the COLLECT is refused with ``CMD_REJECT``. Both orders
must be seen. ``hub_reset_trst_bridge`` accepts a COLLECT that ran once or not
at all in each step and needs at least one that ran.

Group 16 places one transfer at a chosen cycle from an output event: the rise
of ``repair_ready_o``, the rise of ``irq_o`` for the DONE event of a command, or
the first engine bus select of a periodic collect. A first pass finds the
cycle of the event, counted from the release of ``rst_ni`` or from the first
access cycle of a write, and each later pass, on a fresh reset, repeats the
stimulus up to a transfer whose first access cycle is the event's cycle plus
the offset. A read is taken to show the registers as they stand in the first
cycle of its access phase, at whose end a write acts. ``STATUS`` is read at
each offset and, around the end of a load, checked against the cycle of
``repair_ready_o`` together with ``FUSE_NEXT``. A command or window access at
the same offset must be refused exactly while that read shows a load or a
running command, except in the one cycle in which a periodic collect that has
fallen due is held, and taken otherwise. The model gives the registers and
store words after each outcome, and the case checks those of the outcome that
the read called for. The DONE event of a COLLECT or a PROGRAM must show at an
offset exactly when ``STATUS`` at the offset before shows BUSY clear.
``STATUS`` is therefore also read one offset before the first, and BUSY must
stay clear once it has cleared, so the event never shows beside a busy
``STATUS``.

In ``hub_period_write_due`` the placed transfer is a write of
``COLLECT_PERIOD`` with the value that it already holds. The held cycle is the
first offset at which ``STATUS`` shows BUSY and PERIODIC, so the periodic
collect must go on exactly when the ``STATUS`` read two offsets after the
write's offset shows both. ``STATUS`` is read again at offset 4 and two cycles
before the period has run once more from the write. Both reads must show the
periodic collect running when it goes on, and no collect when it is dropped,
which rules out a bus select at the learned cycle and a collect that starts
less than ``COLLECT_PERIOD`` cycles after the write. A dropped collect must
then fall due again. The bus select of a collect that goes on is not compared
with the learned cycle, because the testbench makes only APB accesses depend
on a kept read. A command or window write taken in the held cycle after such
a write, which drops the collect, would have to come through the bridge,
because an APB transfer cannot follow the write that soon, so no case places
it.

Each sweep must see both outcomes. No bridge access is placed, because the
cycle in which it reaches the register file is not specified.

The capture of the access segment holds the address of the last launched
access, which the specification leaves open until the first access after the
TAP's reset has been launched. The testbench therefore does not check the
scan path for unknown bits during the scan that launches that first access
(``bridge_first_launch`` in the stimulus helpers).

Budgets
-------

The testbench measures the following from the ports and prints each as a
``MEASURE <name> <value> <limit>`` line. A figure over its limit fails its
case.

.. table::

   ============================= ============================================ ================================ ============
   budget                        target                                       case                             make target
   ============================= ============================================ ================================ ============
   ``load_ready``                ``repair_ready_o`` within 1,500 cycles of    ``hub_load_full_array``          ``make test``
                                 the release of ``rst_ni``
   ``fuse_answer_worst``         every request acknowledged within 12 cycles  ``hub_load_full_array``          ``make test``
                                 of its first cycle with ``repair_ready_o``
                                 high, every engine requesting
   ``collect_eight_engines``     eight ready engines with one wait state      ``hub_collect_full_eight``       ``make test``
                                 within 2,000 cycles
   ``pass_free_engine7``         ``pready_o`` at most 2 cycles after the      ``hub_pass_beside_collect``      ``make test``
                                 engine's own transfer
   ``pass_beside_collect``       at most one collector transfer plus 2        ``hub_pass_beside_collect``      ``make test``
                                 cycles after the engine's own transfer
   ``post_with_seven_engines``   the memory BIST's POST within 56,000         ``hub_post_mbist_seven_engines`` ``make test``
                                 cycles
   ``fuse_answer_worst_post``    12 cycles, as above, during that POST        ``hub_post_mbist_seven_engines`` ``make test``
   ``store_write_loading``       a store window write within 24 access        ``hub_regs_window_write_bound``  ``make test``
                                 cycles while every engine loads, the
                                 longest of four
   clock                         480 MHz at the slow corner                   synthesis                        ``make synth``
   ============================= ============================================ ================================ ============

The store window bound is taken on the access phase with the cycle of
``pready_o`` counted, and each of the four writes also prints its own figure
(``store_write_loading_<engine>``). The IR and DR lengths of the scan path are
compared bit by bit with the scan model in ``hub_jtag_link_subsets`` and
``hub_jtag_child_idcodes`` and are not printed as figures.

Cover points
------------

Each of the following must be seen in a passing suite.

.. table::

   ========================== ============================================================ ===================================
   cover point                rule                                                         case
   ========================== ============================================================ ===================================
   ``link_rti``               pending links take effect at a falling edge of TCK in        ``hub_jtag_link_states``
                              Run-Test/Idle
   ``link_refused``           a pending port with power good low is refused                ``hub_jtag_link_refused``
   ``link_lost_running``      power good of a linked port low for less than one TCK        ``hub_jtag_power_good_short``
                              period, TCK running
   ``link_lost_stopped``      power good of a linked port pulsed low with TCK stopped      ``hub_jtag_power_good_stopped``
   ``link_meet_fall``         a link update and a power-good fall in one TCK cycle         ``hub_jtag_link_refused``
   ``link_tlr_tms``           Test-Logic-Reset reached by TMS parks every port             ``hub_jtag_reset_tms``
   ``link_trst_scan``         TRST during a scan through linked ports                      ``hub_jtag_reset_trst``
   ``flag_capture_edge``      a TCK flag set in the cycle of its capture is kept           ``hub_jtag_flag_at_capture``
   ``child_link``             a port of a child hub linked through the root                ``hub_jtag_child_idcodes``
   ``load_class``             a blank, a void, a valid and a bad pair in one load          ``hub_records_classes``
   ``load_bad_reason``        a bad pair for each reason: marker, reserved bits, CRC,      ``hub_records_classes``
                              engine, macro, read error
   ``load_replace``           a later record of one macro replaces an earlier one          ``hub_records_classes``
   ``load_blank_err``         a pair that reads blank in one load and with an error in     ``hub_records_error_end``
                              the next
   ``record_cut``             a record cut after each program step                         ``hub_records_cut``,
                                                                                           ``hub_reset_during_program``
   ``serve_wait``             a fuse request waiting for ``repair_ready_o``                ``hub_load_small_engines_early``
   ``prog_pass_over``         PROGRAM passes over a pair that is not blank                 ``hub_program_failures``
   ``prog_void_retry``        a record voided and written again                            ``hub_program_failures``
   ``prog_fail``              a record failing twice                                       ``hub_program_failures``
   ``prog_pg_err``            a program step answered with ``fuse_pg_err_i``               ``hub_program_failures``
   ``fuse_full``              PROGRAM ends with FUSE_FULL                                  ``hub_program_full``
   ``prog_abort``             ABORT during a record and during its second attempt          ``hub_program_abort``
   ``cmd_empty``              a PROGRAM with no DIRTY word and a COLLECT with an empty     ``hub_program_full``
                              mask
   ``serve_parity``           a fuse answer with ``fuse_err`` for a parity error           ``hub_collect_parity_held``
   ``serve_drop``             a fuse answer dropped for an engine reset                    ``hub_reset_engine_mid_traffic``
   ``serve_macro_range``      a fuse request for macro 24 or more                          ``hub_serve_macro_range``
   ``serve_collect_meet``     a collect write and a fuse request on one store word         ``hub_serve_collect_meet``
   ``collect_skip_ready``     a collect skip for MEM_READY clear                           ``hub_collect_field_repairs``
   ``collect_skip_pending``   a collect skip for PENDING                                   ``hub_collect_field_repairs``
   ``collect_skip_held``      a collect skip for HELD                                      ``hub_random_faults_small``
   ``collect_err``            a collect cut by ``PSLVERR`` and by an engine reset          ``hub_collect_engine_reset``
   ``collect_periodic_wait``  a periodic collect falling due while a command runs          ``hub_cover_collect_periodic_wait``
   ``collect_abort``          ABORT during a collect                                       ``hub_cover_collect_abort``
   ``pass_turn``              a pass-through and a collector transfer waiting together     ``hub_pass_beside_collect``
   ``pass_reset``             a pass-through to an engine in reset and one cut by it       ``hub_pass_engine_reset``
   ``window_clean``           a window write that leaves DIRTY clear                       ``hub_regs_restore_one_repair``
   ``window_parity``          a window read and a window write of a word with a parity     ``hub_regs_events_irq``
                              error
   ``refuse_rule``            each refusal rule, over APB and through the bridge           ``hub_regs_refusals`` (APB),
                                                                                           ``hub_regs_bridge_refusals``
                                                                                           (bridge)
   ``meet_apb_bridge``        an APB and a bridge access in one cycle                      ``hub_regs_apb_bridge_meet``
   ``event_clear_raise``      an event raised in the cycle of the write that clears it     ``hub_cover_event_clear_raise``
   ``reset_each``             ``rst_ni`` during the load, a PROGRAM step, a collect and    ``hub_reset_during_load``
                              a pass-through, ``trst_ni`` during a bridge access           (load),
                                                                                           ``hub_reset_during_program``
                                                                                           (PROGRAM step),
                                                                                           ``hub_reset_rst_mid_traffic``
                                                                                           (collect, pass-through),
                                                                                           ``hub_reset_trst_bridge``
                                                                                           (``trst_ni``)
   ``first_access``           an access in the first cycle after each reset                ``hub_reset_rst_mid_traffic``
                                                                                           (``rst_ni``),
                                                                                           ``hub_reset_trst_bridge``
                                                                                           (``trst_ni``),
                                                                                           ``hub_reset_engine_first_cycle``
                                                                                           (engine reset)
   ========================== ============================================================ ===================================

Each point is recorded by a cover property of ``dv/tb/cmb_hub_cover.sv``, which is bound
into every ``cmb_hub_top`` of the top-level and JTAG testbenches. ``make coverage``
fails when a point is not hit, unless ``dv/tests/known_cover_misses.txt`` accepts it
with its reason, and when a point that the list accepts is hit. A point whose parts
come from different cases has a property for each part, and is accepted part by part. The case column names passing cases that hit the point in the
coverage run, and for a point in parts the part that each case hits.

Review cases
------------

The design review of the hub raised the following cases, each covered by the
cases named here.

.. table::

   ====== ================================================================ ==================================
   row    case                                                             test
   ====== ================================================================ ==================================
   HR-01  power good of a linked port low for less than a TCK period and   ``hub_jtag_power_good_short``,
          while TCK is stopped                                             ``hub_jtag_power_good_stopped``,
                                                                           ``hub_jtag_child_power_good``
   HR-02  read errors on the pair after the last record in one load and    ``hub_records_error_end``
          not the next, then two PROGRAMs of one macro
   HR-03  record images cut at each program step, one with a repair word   ``hub_records_cut``,
          of 32'h8380_0000 whose CRC equals that of zero                   ``hub_reset_during_program``
   HR-04  a parity error in the store, an engine reset and a collect, then ``hub_collect_parity_held``,
          PROGRAM, and a window restore during periodic collects           ``hub_collect_restore_periodic``
   HR-05  a restore of an unchanged image plus one field repair, then      ``hub_regs_restore_one_repair``,
          PROGRAM appends one record                                       ``hub_program_restore_image``
   HR-08  a collector write and a window write landing between a fuse      ``hub_serve_collect_meet``,
          answer's store read and its HELD update                          ``hub_serve_window_meet``
   HR-12  a bridge command arriving while an APB window write waits for    ``hub_regs_window_behind_bridge``
          the store
   HR-13  an ABORT and a COLLECT of the two ports in one cycle             ``hub_regs_apb_bridge_meet``
   ====== ================================================================ ==================================

Proofs
------

``make formal`` runs the hub's SymbiYosys tasks of ``dv/formal/hub/hub.sby`` on
``cmb_hub_top_small``. Each property is also written as concurrent SVA in
``dv/tb/cmb_hub_props.sv``, which is bound into ``cmb_hub_top`` in both hub
testbenches, so every top-level and JTAG case checks it. The repair-side tasks
replace the store RAM with one that returns any word, parity errors included,
because none of their properties depends on the stored data. The link tasks
hold ``clk_i`` stopped and the repair side in reset.

.. table::

   ============= ================================================================ ============= ======================
   task          property                                                         engine        result
   ============= ================================================================ ============= ======================
   ``link``      a port changes between parked and linked only in Run-Test/Idle,  abc pdr       proved
                 on a reset or on a power-good loss
   ``follow``    every linked TAP is in the host's state                          abc pdr       proved
   ``program``   PROGRAM writes only inside its target pair, a repair word once,  abc pdr       proved
                 and a header as its body, then its marker, then VOID
   ``marker``    the marker is programmed only after both read-backs passed       abc bmc3      bounded, 116 steps
   ``collect``   a store word the collector writes is not HELD                    abc bmc3      bounded, 100 steps
   ``serve``     every fuse request is answered once, within 12 cycles, and       abc pdr       proved
                 never across an engine reset
   ``ebus``      an engine bus transfer never waits on an engine in reset         abc pdr       proved
   ``cover_*``   the antecedents of the link, serve, collect and program tasks    smtbmc yices  reached
   ============= ================================================================ ============= ======================

The marker task reaches the first records of a PROGRAM only, because the
load of the small hub takes about 85 cycles and the first marker comes at step
112. The collect task found a collector write granted in the cycle after a
fuse answer with a parity error had set the word's HELD bit. The collector now
turns such a write into a read whose answer it drops.

Mutants
-------

Thirty one-line faults of the hub, rows m69 to m98 of the one mutation table
(``dv/mutants/mutants.tsv``), were drawn with ``dv/mutants/draw.py`` over its
units in proportion to their lines of logic, half of them in control logic:
two in the store, nine in the fuse controller, two in the server, two in the
engine bus master, five in the collector, seven in the register file and
three in the access and link units. The table was committed before the first
run. A row runs against the unit testbench of its unit (``tb_hub_serve`` for
the store and the server, ``tb_hub_fuse``, ``tb_hub_apb`` and
``tb_hub_link``), or against a list of top-level cases for the collector and
the register file, which have no testbench of their own. An RTL assertion
that fails in a unit testbench kills a row, as it fails the unit's own run.

A first run was stopped once it showed that assertion failures did not yet
count as kills and that the top-level cases failed on sources not yet
committed. The first complete run, on the committed sources, killed 22 rows
and left eight. Rows m97 (a store write that never sets DIRTY) and m98 (a
PROGRAM walk that stays on engine 0) are caught by top-level cases that read
DIRTY and check the records of several engines, and their rows name those
cases. Three more (m78, m80 and m82) were killed by cases written for them,
and each of these rows names its case.

The lines of three fuse controller rows (m86, m89 and m98) were later changed
by the controller's own fixes, and the rows left the table. Each is back as
an extra row with its own fault on the line that now does that line's job:
m103 (m86) holds the store clear's request low, now on the line that gates it
by the clear count, and m104 (m89) and m105 (m98) step the macro and the
engine of the walk that cleans DIRTY the wrong way. All three are killed, by
``tb_hub_fuse`` and by ``hub_program_dirty_random``.

The last three survivors are proved equal in the hub by formal proofs listed
in ``dv/mutants/proofs.tsv``. Each is bound into the repair-side proof
environment of the small configuration (``hub_fv``) with its checker off and
the bridge's request into the register file cut free, so that accesses from
the TAP of any timing are covered although that environment holds the TAP in
reset. They inherit its other assumptions: APB and fuse array requesters that
keep their protocols, an engine in reset that does not answer, an engine
that holds its fuse request until the acknowledge, and a store RAM that
returns any word. A separate reading of the three proofs against the RTL
found each shadow equal to its row's text and each reader of the mutated
signal asserted, and found that m73 did not yet cut the bridge's request
free, which it now does. The three proofs were also run with the engine
request assumption removed and at the default configuration, and all passed.
Those variants are not kept.

.. table::

   ===== ============================================= =========================================================
   row   fault                                         outcome
   ===== ============================================= =========================================================
   m69   the pending command is cleared by a DONE      proved equal (``m69.sby``): PROG_DONE never comes while a
         event only when PROG_DONE and LOAD_DONE meet  command is pending, and a load that ends with one pending
                                                       is a RELOAD, whose busy term clears it first
   m73   the collector loads its store word in every   proved equal (``m73.sby``): a read answer comes only in
         cycle of its wait                             the wait state, which ends with it, so the word is
                                                       reloaded before the write decision or the store write
                                                       reads it
   m77   a load is active only while LOADING is set    proved equal (``m77.sby``): LOADING is set exactly while
         and READY clear                               READY is clear in every reachable state
   m78   ``STATUS.PERIODIC`` read at bit 6             killed by ``hub_regs_periodic_status``, whose poll for
                                                       PERIODIC with CMD 1 runs out
   m80   the period counter also counts while the      killed by ``hub_collect_period_reload``, which finds the
         store loads                                   periodic collect running right after the RELOAD
   m82   an engine is cut at the end of a macro only   killed by ``hub_collect_reset_store_wait``, in which the
         while its reset is still low                  engine is read once more after a pulse in a store wait
   ===== ============================================= =========================================================

Every top-level hub case but ``hub_xcheck_random_start``, whose random start
the mutation runner does not give, was run against m69, m73 and m77, among
them four cases written for these rows from the specification
(``hub_collect_word_traffic``, ``hub_regs_bridge_command_start``,
``hub_refuse_command_start`` and ``hub_refuse_periodic_reload``), and none
kills them. All 30 rows run in CI, with 27
killed, three proved equal and none waived.

Running
-------

The runner generates the stimulus of every case and runs the cases in
parallel::

   python3 dv/run_hub_tests.py --sim verilator
   python3 dv/run_hub_tests.py --sim sim --sim-cmd "CMD" --sim-random "OPTIONS"

``CMD`` and ``OPTIONS`` are the simulator's command template and its random
start options, taken from the make variables of the tool folder. Cases are
named on the command line to run a subset, and the runner closes with ``N
passed, M failed``. ``python3 dv/run_hub_jtag_tests.py`` runs the JTAG, hierarchy and system
cases the same way, and ``python3 dv/run_hub_openocd.py`` the OpenOCD test.
``make test`` runs them beside the other blocks' suites.

.. table::

   ====================== ============================================================
   suite of ``make test`` content
   ====================== ============================================================
   ``hub sim``            top-level and POST cases, simulator of record
   ``hub verilator``      top-level and POST cases, Verilator
   ``hub jtag sim``       JTAG, hierarchy and system cases, simulator of record
   ``hub jtag verilator`` JTAG, hierarchy and system cases, Verilator
   ``hub openocd``        the OpenOCD test, Verilator
   ``hub model``          the reference model's self-checks
   ``hub scan model``     the scan model's self-checks
   ====================== ============================================================

CI runs the hub's simulator-of-record suites in ``make test`` and its
Verilator runs in ``make coverage``, and the CI runner prints the wall time of
each step at the end of the run.
