Design review
=============

The plan was reviewed before design work by reviewers who took no part in it
and had only the requirements and the plan. Each row is a failing case that
they showed, its severity, the change made and the test or run that covers it.
Rows R-15 to R-20 come from a second review of the plan, rows R-21 to
R-29 from a review of the specification after the transparent tester, the
analyzer and the fault response were added, rows R-30 to R-32 from a
reading of the landed RTL against the specification, rows R-33 to R-40
from a review of the repair flow, quiesce handshake and scheduling
specification, rows R-41 to R-45 from a reading of the landed RTL and its
tests before the release, and rows R-46 to R-49 from a review of the
specification changes that those rows brought. Row R-50 comes from a logic
BIST test after the release, whose ``rst_ni`` pulses set off the bridge's own
assertion.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-01
     - A transparent fail on a live stream leaves a repair pending. Later
       sweeps and ECC events find the same row again, and the allocator treats
       the pending spare as bad or books a second entry, until the spares run
       out and the stream is fenced for one repairable bit.
     - high
     - Lines of a pending repair count as covering in the analyzer lane.
       ECC-triggered tests of a macro with a pending repair are held.
     - ``tb_bira`` (seeded lanes), ``tb_sched`` (held ECC triggers),
       ``repair_live``
   * - R-02
     - Three stuck cells in distinct rows and columns each fail the three
       reads of March C- at 0, giving nine records. No must-repair rule fires
       and the eight-entry store overflows, so a repairable macro is fenced.
     - high
     - A record equal to a stored entry is merged into it.
     - ``tb_bira`` (repeated records of three scattered cells), the 2,000-map
       agreement run, ``bira_post``
   * - R-03
     - The tester has written the complement when a March window or a remap
       takes the macro. Back in transparent mode the read-back sees March data
       and logs a false multi-bit fail.
     - high
     - Leaving transparent mode or a remap change ends the word at a word
       boundary (see R-15). The tester moves only at a word boundary, and a
       March run waits until the tester has left its history macros.
     - ``tb_tt`` stop cases, ``tt_stop``, the Murphi models; for the remap,
       ``tb_sched`` (window macros held from the tester until it has left
       them) and ``repair_live``
   * - R-04
     - Software rewrites the program store element by element while a slice
       runs it, or leaves a program with no reads, and the slice, spare test
       or retest runs a broken program. A slice also overwrites the capture
       between skip-count reruns.
     - high
     - Automatic runs take March C- from a constant table. The store serves
       software runs only and is refused while one runs. Automatic runs never
       write the capture.
     - ``tb_march`` (automatic runs take the table and never load the
       capture), ``lock_slice``
   * - R-05
     - Software starts a March on a macro of a live stream. No run is active,
       so the start is accepted and the engine's reads of that stream return
       zero in mid-job.
     - medium
     - Software runs after ``mem_ready_o`` go through the quiesce handshake,
       and macros of live streams are dropped and reported.
     - ``tb_sched``, ``sw_live_drop``
   * - R-06
     - Done and fail cross to TCK through separate synchronizers. A
       Capture-DR between their arrivals reads done with no fail.
     - high
     - The status word crosses as one snapshot through a request and
       acknowledge. The diagnostic capture crosses the same way.
     - ``dr06_status_phase`` test, bridge proof
   * - R-07
     - A start in the first cycles after reset, during the fuse load, is
       accepted. The fuse load then remaps a macro in mid-run and POST is
       blocked.
     - medium
     - Start commands and program writes are refused from reset release until
       the fuse load and POST are done.
     - ``dr07_start_at_release`` test (APB and TAP)
   * - R-08
     - TRST falls just after Update-DR raised the bridge request. The request
       fields reset while the engine half still synchronizes the request, so
       it writes a reset-valued address and data.
     - medium
     - TRST clears only the request and busy bits. The request fields change
       only at a launch.
     - ``dr08_trst_update`` test, TRST at each TCK phase, and ``tb_access``
   * - R-09
     - The functional address path carried the remap compare and a spare
       address mux, about seven gate levels against the collar's share of the
       cycle.
     - high
     - Spare rows are flops in the collar behind ``cmb_spare_rows``. The macro
       gets the raw address through the test mux alone, and spare data is
       swapped in on read return by a registered select.
     - ``make synth``, functional path against its share
   * - R-10
     - With both spare rows in use, one bad cell in a spare row made the
       macro unrepairable, although steering that column repairs it. One bad
       cell in the spare column discarded the whole column.
     - medium
     - Spare defects are recorded per cell, and a partly bad spare is used
       where the other spare type covers its bad cells.
     - the 2,000-map agreement run with spare defects, ``tb_bira``,
       ``tb_repair``, ``repair_spare_bad``
   * - R-11
     - With the word sequencer in a central unit, a transparent word cost 14
       to 17 cycles at 50% idle, over the pass requirement.
     - medium
     - The word engine and holding register sit in each history collar.
       Dependent ops are offered the cycle after their data is captured.
     - ``tb_tt`` pass times, ``tt_pass_time``
   * - R-12
     - The analyzer lane's one-record-a-cycle update plus the binding mux was
       1.4 to 1.8 ns without slack.
     - medium
     - The record is registered after the binding mux, and the update is
       split into compare and update stages with forwarding.
     - ``tb_bira`` (a record every cycle on one row and one column),
       ``make synth``
   * - R-13
     - An engine-domain reset loses in-field repairs and fences. With POST
       disabled, a fenced macro goes back into service.
     - medium
     - With ``post_en_i`` low, ``mem_ready_o`` waits for a release bit after
       the fuse load.
     - ``post_disabled``, ``restore_release``
   * - R-14
     - The budget register and the software mask had no limit, so more macros
       than analyzer lanes could run at once.
     - medium
     - The budget takes 1 to ``max_active`` and a mask at most ``max_active``
       macros. Other values are refused.
     - ``dr14_limits`` test
   * - R-15
     - The tester has written the complement of a live word when software
       ends transparent mode. Aborting as for a functional write leaves the
       complement in the macro and the true data only in the invalidated
       holding register.
     - high
     - Only a functional write to the word aborts it without a restore. Any
       other stop keeps the collar in transparent mode with the holding
       register valid until the restore is accepted.
     - ``tb_tt`` (stop at each step of a word), ``tt_stop``, the Murphi
       models
   * - R-16
     - A quiesce request is withdrawn on time-out while the job scheduler's
       ack is on its way. The ack is still low, so the next request is raised
       and the late ack is taken as its grant.
     - high
     - A request is never withdrawn before its ack. After a time-out the
       request and its fields are held until the ack rises, the grant is
       released unused and the block waits for the ack to fall.
     - ``tb_sched``, ``qsc_late_ack``, ``qsc_timeout``
   * - R-17
     - The allocator must run again after a spare test, but the lane that
       held the macro's fails has been rebound to other macros and gives a
       clean verdict.
     - high
     - Spare-test results go to the defect record, and the allocator runs
       again on a fail map rebuilt by an analyzed run of the macro in the
       same window. This replaced the first fix, which kept fail entries
       tagged by macro, because a rerun needs no extra fail store and cannot
       hold a stale map.
     - ``tb_repair``, ``repair_spare_bad`` (POST waves rebind the lanes
       before the spare test)
   * - R-18
     - A bad cell of a spare column already in use is covered by that same
       column in the allocation, so a repair that changes nothing is
       reported and the stream is fenced later.
     - medium
     - A fail in the steered column is recorded as a defect of the spare
       column at that row before allocation, so a spare row must cover it.
     - ``tb_bira``, the analyzer model's self-tests, ``bira_post``
   * - R-19
     - Target-ready, cleared asynchronously by ``rst_ni``, falls in the setup
       window of the TCK edge of a launch. The request flop sets while the
       busy flop does not, nothing aborts the request and the next access
       never completes.
     - high
     - ``rst_ni`` clears only an engine-domain ready flop. Its value crosses
       through two TCK flops that ``rst_ni`` does not reset, and only that
       value gates launch, busy and abort.
     - ``tb_access`` (engine reset during an access), bridge proof
   * - R-20
     - The POST budget resets to 8 and POST starts within about 200 cycles of
       reset release, too soon for software to lower it on eight controllers.
     - medium
     - The budget is loaded from the ``post_budget_i`` strap at reset
       release, and the register can change it later.
     - ``post_straps`` and ``post_strap3`` tests
   * - R-21
     - An engine write aborts a word whose W2 is waiting, and the engine
       reads the word in the next cycle. The text let that read hit the
       holding register and return the old data.
     - high
     - The abort takes effect in the cycle after the write, and from then
       on reads return the macro's data until the retry's W1. The design
       already blocked the hit with the registered abort, so only the text
       changed.
     - the Murphi pipeline model, the ``tt:safety`` proof, ``tb_tt``
   * - R-22
     - A fence set by the block meets a ``FENCE_CLR`` or ``MCE`` clear, or
       software clears a stream between the verdict and the fence, and the
       fence of an unrepairable macro is lost.
     - high
     - The block applies the fence at the end of its pipeline whatever was
       cleared in between, and a set wins over a clear in one cycle.
     - ``tb_fault`` (random clears against verdicts)
   * - R-23
     - A history macro under transparent test is found unrepairable. The
       text gave no stop for a fence, so the macro stayed in service for the
       rest of the pass.
     - high
     - A fence is a stop reason, so the tester leaves at the word boundary.
       ``FENCE``, ``mce_o`` and ``job_retry_o`` do not wait for it.
     - ``fence_hold_set`` and ``fence_hold_verdict`` (a fence at every
       offset of the hold window on the swept macro), ``fence_runtime`` (the
       tester on the other macro of the stream)
   * - R-24
     - A START accepted while the analyzer still works on the previous run
       of the same macro, then an ABORT. The text cleared the ``ANA`` word at
       "start", which either lost the previous verdict or contradicted the
       rule for aborted runs.
     - medium
     - ``ANA`` is cleared at the launch, the previous allocation always ends
       before it, and an ABORT before the launch acts just after it.
     - ``bira_runs``
   * - R-25
     - A START names a history macro whose word sits between W1 and W2. The
       text did not say when the macro starts dropping engine accesses, and
       one reading left ``~D`` in a row outside the run.
     - medium
     - The macros drop engine accesses from the launch, and the launch waits
       for the tester to leave them at the word boundary.
     - ``tt_stop``
   * - R-26
     - ``rst_ni`` withdraws a quiesce request whose acknowledge is on its way,
       and the late acknowledge grants the first request after reset.
     - medium
     - After reset the first request waits until the acknowledge has been low
       for ``QSC_TIMEOUT`` cycles in a row, and an acknowledge that rises
       before any request is waited out. A time-out meeting an acknowledge is a
       grant.
     - ``tb_sched``, ``qsc_late_ack``
   * - R-27
     - The last POST wave finds an unrepairable macro. ``mem_ready_o`` rose
       with the wave's end, so the macro served jobs before its fence, and
       fences of earlier waves pulsed ``job_retry_o`` with no job running.
     - medium
     - ``mem_ready_o`` waits for the last analysis and its fences, and
       ``job_retry_o`` pulses only after ``mem_ready_o``.
     - ``bira_post3`` (an unrepairable Huffman macro fenced before
       ``mem_ready_o`` with no pulse), ``tb_sched``
   * - R-28
     - ``rst_ni`` falls between W1 and W2 of a transparent word, and the word
       keeps ``~D``.
     - low
     - No design change. The engine shares ``rst_ni`` and abandons every job
       with it, so the specification makes the macro contents scratch across
       that reset (see R-32).
     - ``reset_tt_window``
   * - R-30
     - The collar's spare-row write enable is decoded from the engine address
       through the remap compare and fanned out to a whole spare row, and
       misses 480 MHz by 15.3 ps before layout.
     - medium
     - The spare-row write is registered one stage, and the pending word is
       forwarded to a read of the same spare row in the next cycle, so the
       ports see no change.
     - ``tb_collar`` forwarding cases, ``fwd_hist``, ``fwd_table``,
       ``make synth``
   * - R-31
     - A history macro is unrepairable and its stream fenced. Software clears
       the fence, and the next transparent pass on the macro is unrepairable
       again. The fault response fenced on a change of the verdict, saw none,
       and left the bad macro in service.
     - high
     - Every unrepairable result of a run, a pass or the repair flow fences,
       whatever the earlier verdict.
     - ``tb_fault``, ``fence_again_tt``, ``fence_again_run``,
       ``fence_again_table``
   * - R-32
     - The known issues said that ``rst_ni`` between W1 and W2 leaves a word
       complemented, while ``reset_midrun`` let the engine read data written
       before the reset, so the project assumed that history survives the
       reset.
     - medium
     - The specification makes the macro contents scratch across ``rst_ni``
       (the engine abandons its jobs with it). The reference model voids them
       at reset and ``reset_midrun`` checks only data written after it.
     - ``reset_midrun``, ``reset_tt_window``
   * - R-29
     - TARGET_GO outcomes were open: a target of 16 or more, a blocked
       target, a second TARGET_GO, the pass that was cut short.
     - low
     - The specification gives each outcome as the design behaves.
     - ``tb_tt`` sweep cases, ``tt_regs``
   * - R-33
     - A ``REPAIR`` restore write lands during a software run and changes the
       remap under it, so a sound macro gives multi-bit fails and is fenced. A
       restore after a software run left a pending repair is erased when that
       repair is applied.
     - high
     - ``REPAIR`` writes are refused while a software run is active or waiting
       or a repair is being carried out, and an accepted write drops the
       macro's pending repair.
     - ``tb_access``, ``tb_repair``, ``restore_release``
   * - R-34
     - RELEASE written during a software run before ``mem_ready_o`` raises
       ``mem_ready_o`` mid-run, so jobs start on macros that the run holds,
       outside any window.
     - high
     - RELEASE is taken only when no software run is active or waiting, the
       analyzer is idle and no repair is pending or being carried out.
     - ``tb_sched``, ``restore_release``
   * - R-35
     - A pending repair is seeded into a lane, new fails make a second must-
       repair column, and the seeded lane ends unrepairable, fencing a macro
       that an unseeded analysis would repair.
     - medium
     - A seeded lane's unrepairable verdict is no unrepairable result. The
       pending repair is kept and its repair starts with an unseeded re-
       analysis.
     - ``tb_bira``, ``tb_fault``, ``tb_repair``, ``tt_defects``
   * - R-36
     - Two multi-bit rows and a spare row known bad at one column leave no
       residual fail, so the allocator never tries that column as the column
       entry and reports unrepairable, although the column entry and both spare
       rows cover it.
     - medium
     - The single bad column of each spare row is tried as a column entry after
       the residual-fail columns.
     - ``tb_bira``, the 2,000-map agreement run (now 2,000 of 2,000)
   * - R-37
     - Before ``mem_ready_o`` a START accepted while a repair is being carried
       out must launch within three cycles while the next repair run must
       launch within eight, on the same macro.
     - medium
     - Repairs before ``mem_ready_o`` run after the last POST wave or while no
       software run is active or waiting, and a START accepted during a repair
       launches after it ends.
     - ``tb_sched``
   * - R-38
     - ``ECC_THRESH`` is set below a count that has already passed it, and the
       equality compare never fires again until reset.
     - medium
     - A count at or above the threshold after an event triggers.
     - ``tb_sched``, ``ecc_thresh``
   * - R-39
     - An ECC-triggered history pass is cleared when its TARGET_GO is made,
       then replaced by software's TARGET_GO or cut short, and is lost. Lowest-
       first service starves the other macros.
     - medium
     - A trigger clears only when a pass over its macro ends, and triggered
       macros are served in rotation.
     - ``tb_sched``, ``ecc_thresh``
   * - R-40
     - The job scheduler holds its acknowledge high after the request falls.
       Every new request waits for it to fall and the time-out, which counts
       only from a raised request, never fires, so the block hangs silently.
     - medium
     - The time-out also runs while the block waits for the acknowledge to
       fall. It raises the event once and ends a waiting software run.
     - ``tb_sched``
   * - R-41
     - The re-analysis or retest of a repair ends unrepairable. The fault
       response took that run's ``ANA`` word and, two cycles later, the
       flow's own verdict, so ``FENCE``, ``EVENT.FENCE``, ``irq_o`` and
       ``mce_o`` were raised twice for one macro, and an ``MCE`` clear
       between the two saw a second machine check.
     - medium
     - The repair manager gives one result per outcome: the flow's, in the
       cycle of its deciding ``ANA`` word, for the macro under repair, and an
       unrepairable word of an unseeded lane for every other macro. The fault
       response takes only these results.
     - ``tb_repair``, ``tb_fault`` (clears at each offset after a result),
       ``fence_once_hist``, ``fence_once_table``, ``fence_again_run``,
       ``fence_again_tt``, ``fence_again_table``
   * - R-42
     - A repair whose spares were already tested applies its remap nine
       cycles after the grant with no run that would hold the tester off. The
       tester left its collar seven cycles after the grant, so the margin
       rested on idle engine ports and the length of the check pipeline.
     - low
     - A repair starts only when the collar of its macro is out of
       transparent mode. A concurrent assertion in ``cmb_top`` checks in
       every test that no remap changes while a word is held.
     - ``tb_repair`` (repair held for transparent mode), the assertion
       ``a_no_remap_in_transparent`` in every top-level test
   * - R-43
     - A history macro is fenced while the tester holds one of its words.
       The collar stayed in transparent mode until the tester had seen the
       check of the word, up to four cycles after the restore, so the fenced
       macro still served engine reads and writes.
     - high
     - The word engine tells the collar whether it holds a word, and the
       collar follows the fence from the cycle after the word ends.
     - ``fence_hold_set``, ``fence_hold_verdict``, the assertion
       ``a_fenced_after_word`` in every top-level test
   * - R-44
     - A repair needs the spare column while that column has a stuck cell.
       No top-level test reached the repair flow's merge of a new bad cell
       found by the spare-column test, so half of the rule that spares are
       tested before use was unexercised at the top.
     - medium
     - No change to the design. Top-level tests cover a bad spare-column
       cell covered by a spare row, one in a row that a fuse entry serves,
       two and three bad cells, and every spare bad.
     - ``repair_spare_column``, ``repair_spares_bad``
   * - R-45
     - While the tester moves to the next macro, ``TT_STATUS`` showed the new
       macro with the last word of the previous pass.
     - low
     - The word field shows ``TT_LO`` from the start of the move.
     - ``tt_status_move``, ``tb_tt`` (sweep)
   * - R-46
     - A repair starts in the cycle in which a pass over its macro ends. The
       pass's allocation, up to 64 cycles later, used the repair state after
       the apply and its verdict was dropped as a run of the repair.
     - medium
     - A repair starts only while the analyzer is idle.
     - ``tb_repair`` (repair held while the analyzer is busy); no top-level
       test places a pass end on the grant
   * - R-47
     - The rules for a set and a clear in one cycle could not be checked,
       because the specification gave neither the cycle in which a register
       write acts nor the cycle in which the block sets a fence after its
       result.
     - medium
     - The register map gives the cycle in which a write acts, and the fault
       response gives the cycles of the fence, ``mce_o``, ``job_retry_o``
       and ``EVENT.FENCE`` after a result. A set wins over a clear in one
       cycle for ``EVENT``, ``PROTO_ERR`` and ``MCE`` alike.
     - ``fence_once_hist``, ``fence_once_table`` (clears from six cycles
       before to fourteen after the raise), ``tb_fault``
   * - R-48
     - The cycle in which a fence stops the tester was not given, so whether
       a word in progress ran on to its restore, and what a fence lifted in
       mid-word did, were open.
     - medium
     - A fence requests the stop from the cycle in which ``FENCE`` rises. A
       restore already under way completes, and the collar follows ``FENCE``
       from the cycle after the word ends.
     - ``fence_hold_set``, ``fence_hold_verdict``
   * - R-49
     - Several outcomes of the fault response and the sweep were open: the
       results of one cycle on different streams, a clear that loses to a
       set on a stream already fenced or on a table fence, the pending repair
       after a second-round retest, and ``TT_STATUS`` when every history
       macro is blocked.
     - low
     - Each is now given in the specification and matches the RTL.
     - ``tb_fault``, ``tb_repair``, ``tb_tt``; no top-level test places two
       results on different streams in one cycle
   * - R-50
     - An ``rst_ni`` pulse shorter than the synchronizer round trip meets a
       status snapshot in flight. The engine half loads its hold register
       again for a request that was high before the reset, while the TCK half
       copies the register on an acknowledge given before the reset, so bits
       10:3 of the status segment can mix two cycles.
     - medium
     - The engine half loads a status or diagnostic snapshot only for a
       request seen low since its reset. The TCK half drops a pending
       snapshot request while target-ready is low and raises none then.
     - ``reset_status_snapshot``, ``bridge:reset``

Logic BIST controller
---------------------

The plan of the logic BIST was reviewed in the same way before design work.
Rows LR-01 to LR-05 come from that review. Rows LR-06 to LR-16 come from a
review of its interface specification before the RTL was complete, by a
reviewer who had only the requirements, the plan and the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LR-01
     - With the POST strap set, a segment stayed in reset until it had been
       tested. Its scan cells then ignore the shift pulses, nothing useful
       is compacted, and every power-on fails and fences the engine, or
       passes whatever fault is injected.
     - high
     - Step 1 of a test releases ``seg_rst_no`` after ``seg_test_o`` has
       gated the segment's clocks. POST holds a segment in reset only until
       its test begins.
     - ``lbist_post_pass``, ``lbist_post_pass_mixed``, ``lbist_post_full``,
       ``lbist_post_fault``, ``lbist_post_random``
   * - LR-02
     - A software run whose quiesce request times out, or whose segment is
       live at the acknowledge, left the segment's status as it was, so
       software read the PASS and signature of an earlier test.
     - high
     - ``RUN_STATUS`` is cleared at the start. A time-out or a live segment
       ends the run as DEFERRED with DONE set, and only a run that executed
       writes its segment's record.
     - ``lbist_slice_sw_deferred``
   * - LR-03
     - An entry carried a chain length shorter than the segment's chains.
       Most cells kept the last job's state, so a good segment failed at
       random in slices and fenced the engine.
     - high
     - The longest chain of each segment is in the configuration, and every
       test shifts exactly that length. Entries carry no length.
     - ``lbist_mixed_slices``, ``lbist_random_mixed``
   * - LR-04
     - The clock enable is a flop, so a strobe is decided a cycle ahead. A
       dump into a FIFO that is not read overran it by two slices, and with
       the FIFO full an abort waiting for the next strobe never acted, so
       the quiesce window was held for good.
     - high
     - The sequencer stalls while the free entries are no more than the
       slices in flight. An abort during a stall acts at once and flushes
       the FIFO.
     - ``lbist_dump_no_reads``, ``lbist_dump_slow_reads``,
       ``lbist_dump_abort``
   * - LR-05
     - The debugger read a dump slice through the TAP, the engine half
       popped it, and TRST fell before the response was shifted out. The
       retry returned the next slice, so the dump was one slice short.
     - medium
     - Reading the dump registers does not pop and gives the slice index. A
       separate write pops the slice.
     - ``lbist_dump_tap_trst``
   * - LR-06
     - During POST an entry prefetched while the previous test ran was
       judged at once. A ROM error on it ended POST with
       ``logic_ready_o`` high while the previous segment was still under
       test, and the later PASS of that test overwrote the NOT_RUN record.
     - high
     - A prefetched entry is judged in the cycle after the running test has
       ended, so outcomes and records follow the order of the tests.
     - ``lbist_error_rom_word``, ``lbist_post_random``
   * - LR-07
     - After an ``rst_ni`` pulse during a fetch, the ROM's answers to
       requests made before the reset were taken as words of the next entry.
     - medium
     - The ROM shares ``rst_ni`` and gives no answer after a reset to a
       request made before it.
     - ``lbist_reset_mid_test``
   * - LR-08
     - With a job scheduler that never acknowledges, a software run started
       after a slice had timed out could never raise its own request and
       stayed busy for good, and every later START was refused.
     - medium
     - A software run that has seen no acknowledge ``QSC_TIMEOUT`` cycles
       after its start ends as DEFERRED, also while the handshake is held by
       an earlier request.
     - ``lbist_slice_sw_deferred``, ``lbist_slice_timeout``
   * - LR-09
     - An abort in a dump unload that was not stalled left slices in the
       FIFO, so the run and its window were held until software read them
       or aborted again.
     - medium
     - Every abort of a dump run flushes the FIFO, with the slices still on
       their way to it.
     - ``lbist_dump_abort``
   * - LR-10
     - An abort after the compare of a dump run turned a FAIL into ABORTED,
       leaving the fence up with no FAIL recorded.
     - medium
     - Past the last strobe an abort only flushes the FIFO and ends the run,
       and the outcome stays that of the compare.
     - ``lbist_dump_abort``
   * - LR-11
     - The rule for the fall of the quiesce request contradicted the dump
       rule, and the cycle of DONE after a dump run was not given.
     - low
     - The request falls in the cycle after the run's decision, which for a
       dump run waits for the FIFO to empty.
     - ``lbist_dump_no_reads``
   * - LR-12
     - An abort that met the acknowledge, the time-out, the last strobe or
       the first isolation cycle had no defined outcome.
     - medium
     - The abort acts in a stated cycle, and the table of aborts gives the
       outcome for each place of the run in that cycle.
     - ``lbist_error_abort_steps``, ``lbist_error_abort_sweep``
   * - LR-13
     - A START from the entry registers holding an illegal entry was
       accepted and raised the machine-check error on a good engine.
     - medium
     - That START is refused.
     - ``lbist_error_refused``
   * - LR-14
     - The fixed cost of ``L*D+2G+64`` cycles cannot hold for segment resets
       much longer than 16 cycles, for dump runs, or after several NOT_RUN
       segments in POST.
     - medium
     - The specification states the bound for ``R`` up to 16, every shipped
       configuration, gives the general bound, leaves dump runs out and
       counts a POST test from the later of the previous test's end and the
       previous NOT_RUN.
     - ``lbist_fixed_cost``, ``lbist_fixed_cost_short``
   * - LR-15
     - A START and a due slice that met on an idle handshake had no defined
       order.
     - low
     - Both are sampled in every cycle in which the handshake is free, and
       software is served first.
     - ``lbist_slice_sw_priority``
   * - LR-16
     - Several register outcomes were open: START and ABORT in one write,
       ``SEG_EN`` bits above the segment count, the run status fields at
       START, ``FAIL_ENTRY`` of a run from the registers, ``RUN_DONE`` for
       ABORTED and DEFERRED, ``SLICE_DONE`` for a NOT_RUN slice and
       ``POST_RESULT`` without the strap.
     - low
     - Each is stated once in the register map.
     - ``lbist_error_refused``, ``lbist_slice_not_run_defer``

Test-access and repair-data hub
-------------------------------

The plan of the hub was reviewed in the same way before design work. Rows
HR-01 to HR-05 come from that review. Rows HR-06 to HR-18 come from a review
of the hub's specification by a reviewer who had no part in it and read only
the requirements, the plan and the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - HR-01
     - A linked port's power drops and returns while TCK is stopped. A
       two-flop synchronizer never sees the low level, so the port stays
       linked while its TAP was reset, and every TAP after it in the path
       gets wrong bits with no flag.
     - high
     - Power good passes a reset-style synchronizer that a low level clears
       at once. A low pulse of any width parks the port and sets LINK_LOST.
     - ``hub_jtag_power_good_short``, ``hub_jtag_power_good_stopped``,
       ``hub_jtag_child_power_good``, ``tb_hub_link``
   * - HR-02
     - The read of the blank pair after the last record returns an error.
       The load takes the next blank pair as the end and PROGRAM appends a
       record there, so a later load that reads the first pair blank ends the
       list early and a newer record of the same macro lands before the older
       one, which then wins.
     - high
     - The load reads the whole array, and the next free pair is the one
       after the last pair that is not blank. PROGRAM reads a target pair
       first and passes over one that is not blank.
     - ``hub_records_error_end``, ``hub_program_failures``
   * - HR-03
     - Power falls after a record's header and before its repair word. A
       repair word that is a multiple of the CRC polynomial (32'h8380_0000)
       gives the CRC of zero, so the cut record loads as "no repair" and
       replaces the earlier one.
     - high
     - The repair word and the header body are written and read back first,
       and the marker last. A failed read-back programs VOID.
     - ``hub_records_cut``, ``hub_reset_during_program``
   * - HR-04
     - A soft error in a store word answers the engine with ``fuse_err``. The
       engine drops the word, and the next collect writes its zero into the
       store as DIRTY, which PROGRAM then fuses over the good record. A
       periodic collect likewise overwrites an image restored through the
       window before an engine has loaded it.
     - high
     - A HELD bit per word, set by a window write or an answer with
       ``fuse_err`` and cleared by a clean answer. The collector leaves HELD
       words alone. RELOAD mends a parity error.
     - ``hub_collect_parity_held``, ``hub_collect_restore_periodic``
   * - HR-05
     - Software restores an image through the window, mostly unchanged, and
       every word becomes DIRTY, so PROGRAM fills the array with duplicates
       and raises FUSE_FULL before it reaches a real field repair.
     - medium
     - A window write sets DIRTY only when it changes the word.
     - ``hub_regs_restore_one_repair``, ``hub_program_restore_image``
   * - HR-06
     - A load clears HELD, so after a RELOAD that mends a parity error, or
       after ``rst_ni``, an engine still holds the stale or dropped word. The
       next collect takes it as a field repair, and PROGRAM fuses it over the
       good record.
     - high
     - The collector leaves a macro whose ORIGIN shows no field entry.
     - ``hub_collect_stale_after_reload``
   * - HR-07
     - PROGRAM takes a DIRTY word with a parity error, computes the CRC over
       the corrupted value and fuses a record that loads as valid and replaces
       the earlier one for good.
     - high
     - PROGRAM raises PARITY_ERR for such a word, writes no record, leaves it
       DIRTY and goes on.
     - ``hub_program_failures``, ``tb_hub_fuse``
   * - HR-08
     - A window or collector write lands between a fuse answer's store read
       and its HELD update. The clean answer clears HELD while the engine
       holds the word from before the write, so a later collect overwrites
       the newer word.
     - high
     - An answer whose read comes before such a write sets HELD instead of
       clearing it.
     - ``hub_serve_collect_meet``, ``hub_serve_window_meet``
   * - HR-09
     - Nothing cleared a lost port's pending bit, so the next Run-Test/Idle
       linked it again with its TAP reset to a different state.
     - medium
     - A loss clears the port's pending bit, and power good is taken as it
       stood before the edge.
     - ``hub_jtag_power_good_short``, ``hub_jtag_power_good_stopped``,
       ``hub_jtag_refused_held``
   * - HR-10
     - The specification withdrew a fuse request at ``rst_ni`` while the
       array must answer every request, so a late acknowledge could be taken
       for the first read of the new load.
     - medium
     - The array is reset with ``rst_ni`` and answers no request raised
       before it.
     - ``hub_reset_during_program``
   * - HR-11
     - An APB transfer whose access phase runs on across ``rst_ni`` had no
       outcome, so it could be carried out twice or hang.
     - medium
     - It is answered with ``PSLVERR`` after the release and changes nothing.
     - ``hub_reset_rst_mid_traffic``
   * - HR-12
     - Accesses of the two ports that do not meet in one cycle had no order,
       so a command could start while a window write of the other port was
       still under way.
     - medium
     - The register file serves one access at a time, and a pass-through does
       not hold up the other port.
     - ``hub_regs_window_write_bound``, ``hub_regs_window_behind_bridge``
   * - HR-13
     - The table of meeting requests refused the second of two commands even
       where the ordinary rules take it (an ABORT meeting a COLLECT).
     - medium
     - The second access is taken under the ordinary rules.
     - ``hub_regs_apb_bridge_meet``
   * - HR-14
     - The link events crossed into ``clk_i`` as toggles, so a reset of
       either domain alone raised an event.
     - medium
     - They cross as pulses, whose rising edge raises the event.
     - ``hub_reset_trst_mid_traffic``, ``hub_jtag_reset_trst``
   * - HR-15
     - The per-engine registers of engines at or above ``neng`` were not
       defined, so a window write could alias another engine's word.
     - low
     - They are refused.
     - ``hub_regs_refusals`` (the engine window past the last engine); no case
       reads the registers of an absent engine on the small configuration
   * - HR-16
     - A window write of an unchanged word sets HELD, so a field repair that
       an engine made before it is not collected until the engine is served
       again.
     - low
     - None. A window write sets HELD as the block's rules require, and the
       specification tells software to restore an image before the engines
       are released.
     - not applicable
   * - HR-17
     - The collect bound of 2,000 cycles does not hold with continuous
       pass-through traffic, which takes every other turn.
     - low
     - The bound is stated without pass-through traffic.
     - ``hub_collect_full_eight``
   * - HR-18
     - The specification said a cut record loads as bad or blank, but one cut
       only in its VOID write loads as valid, and periodic collects start at
       least, not exactly, a period apart.
     - low
     - Both are stated as they are.
     - ``hub_records_cut``
