Logic BIST interface specification
==================================

The logic BIST controller tests the logic of one DEFLATE engine with
pseudo-random patterns through the engine's scan chains, at power-on and in
short slices between jobs. It is a block of its own (``cmb_lbist_top``) and
needs nothing of the memory BIST. This document gives what is seen at its
ports and in its registers. Sizes are those of the default configuration
(``LBIST_CFG_DEFAULT`` in ``cmb_lbist_pkg``) unless a configuration field is
named.

Configuration
-------------

.. table::

   ================ ======================================= ============= ======= =======
   field            meaning                                 default       small   mixed
   ================ ======================================= ============= ======= =======
   ``num_seg``      segments ``NSEG``, 1 to 8               4             2       4
   ``num_chains``   scan chains per segment ``NC``, 1 to 64 32            4       40
   ``l_max``        longest chain of any segment, at most   1024          8       64
                    1024
   ``seg_len``      longest chain ``L`` of each segment     896, 768,     8, 5    9, 1,
                                                            1024, 544             23, 64
   ``prpg_w``       PRPG width, 32                          32            32      32
   ``prpg_poly``    PRPG polynomial                         see below
   ``misr_w``       MISR width, 32 to 64                    32            32      32
   ``misr_poly``    MISR polynomial                         see below
   ``entries``      ROM entries per segment, 1 to 16        4             2       4
   ``reset_cycles`` segment reset after a test ``R``, 2 to  16            4       16
                    255
   ``fifo_depth``   dump FIFO entries                       4             4       4
   ``idcode``       TAP identification                      32'h1CB1_0001
   ================ ======================================= ============= ======= =======

``seg_len`` lists segments 0 upward. The small configuration is the one of
the proofs and the layout trials. The mixed configuration is used in
simulation only, for segments of very unequal length and for more chains than
MISR inputs.

Clocks and resets
-----------------

``clk_i`` is the engine clock (480 MHz) and ``rst_ni`` its active-low
asynchronous reset, released synchronously to ``clk_i``. ``tck_i`` (up to
50 MHz, asynchronous to ``clk_i``) clocks the TAP, with ``trst_ni``. The APB
slave, the test-data ROM port, the job scheduler port and every segment
output are in the ``clk_i`` domain and are reset by ``rst_ni``.

.. table::

   ============================ ==================================================
   event                        effect
   ============================ ==================================================
   ``rst_ni`` asserted alone    Every ``clk_i`` register returns to its reset
                                value. A test in progress is gone and leaves no
                                record. ``seg_test_o``, ``seg_clk_en_o``,
                                ``seg_se_o``, ``seg_xb_o``, ``seg_iso_o``,
                                ``scan_in_o``, ``qsc_req_o``, ``rom_req_o``,
                                ``logic_ready_o``, ``lbist_err_o``,
                                ``eng_fence_o`` and ``irq_o`` are low, and
                                ``seg_rst_no`` is low for every segment. The TAP
                                side sees target-ready fall, aborts an access in
                                flight and launches none until target-ready is
                                back, as in the memory BIST.
   ``rst_ni`` released          POST runs if ``lbist_post_en_i`` is high.
                                Otherwise every segment leaves reset and
                                ``logic_ready_o`` rises two cycles later. APB
                                transfers are served from the first cycle.
   ``trst_ni`` asserted alone   The TAP goes to Test-Logic-Reset, the SIBs close,
                                busy and the bridge request clear. Runs, POST,
                                slices and the register file carry on. An access
                                that the engine half had already taken completes
                                once. No access is created by the reset.
   ============================ ==================================================

While ``rst_ni`` is low, ``pready_o`` is low and the TAP refuses every
register access, so no port accepts a transfer while the logic behind it is
in reset. An APB transfer that ``rst_ni`` catches in its setup or access
phase has no effect and is answered with ``PSLVERR`` once the reset is
released.

Ports
-----

``cmb_lbist_top`` takes the configuration ``CFG`` and the ROM request and
response types ``rom_req_t`` and ``rom_rsp_t`` as parameters.

.. table::

   ==================== === ============= =================================================
   port                 dir width         description
   ==================== === ============= =================================================
   ``clk_i``            in  1             engine clock
   ``rst_ni``           in  1             engine-domain reset, active low
   ``tck_i``            in  1             TAP clock
   ``trst_ni``          in  1             TAP reset, active low
   ``lbist_post_en_i``  in  1             static strap: run POST after reset
   ``tms_i``            in  1             test mode select, sampled on rising TCK
   ``tdi_i``            in  1             test data in, sampled on rising TCK
   ``tdo_o``            out 1             test data out, changes on falling TCK
   ``tdo_oe_o``         out 1             high in Shift-IR and Shift-DR
   ``psel_i``           in  1             APB4
   ``penable_i``        in  1
   ``pwrite_i``         in  1
   ``paddr_i``          in  12            byte address, bits 1:0 ignored
   ``pwdata_i``         in  32
   ``pstrb_i``          in  4             a write with a strobe other than 4'hF is refused
   ``pprot_i``          in  3             ignored
   ``prdata_o``         out 32            zero for writes and refused reads
   ``pready_o``         out 1
   ``pslverr_o``        out 1             valid with ``pready_o``
   ``rom_req_o``        out ``rom_req_t`` valid and word address
   ``rom_rsp_i``        in  ``rom_rsp_t`` valid, error and data word
   ``qsc_req_o``        out 1             quiesce request
   ``qsc_ack_i``        in  1             quiesce acknowledge
   ``seg_live_i``       in  ``NSEG``      segment holds a continued job's state
   ``seg_test_o``       out ``NSEG``      segment clock gates take ``seg_clk_en_o``
   ``seg_clk_en_o``     out ``NSEG``      one segment clock pulse per cycle high
   ``seg_se_o``         out ``NSEG``      scan enable
   ``seg_xb_o``         out ``NSEG``      X-bounding of the segment's inputs
   ``seg_iso_o``        out ``NSEG``      clamp of the segment's outputs
   ``seg_rst_no``       out ``NSEG``      segment reset, active low
   ``scan_in_o``        out ``NC``        scan-in bit of each chain, shared by all
                                          segments
   ``scan_out_i``       in  ``NSEG*NC``   scan-out bit of each chain of each segment,
                                          packed ``[NSEG-1:0][NC-1:0]``
   ``logic_ready_o``    out 1             POST is over, the engine may take jobs
   ``lbist_err_o``      out 1             sticky machine-check-class error
   ``eng_fence_o``      out 1             sticky engine fence
   ``irq_o``            out 1             ``EVENT & IRQ_EN`` is non-zero
   ==================== === ============= =================================================

Every output but ``tdo_o`` and ``tdo_oe_o`` is driven by a ``clk_i`` flop.
``tms_i``, ``tdi_i`` and the release of ``trst_ni`` must be settled 30% of
the TCK period after the falling edge of TCK (6 ns at 50 MHz), and ``tdo_o``
is valid 10% of the period after the falling edge that launches it (2 ns).
The hub's link ports are timed to the same figures.
``pready_o``, ``pslverr_o`` and ``prdata_o`` follow the APB4 protocol with
one wait state: ``pready_o`` rises in the second cycle of the access phase.

Segments
--------

A segment's cells shift or capture at the ``clk_i`` edge that ends a cycle in
which ``seg_clk_en_o`` of that segment is high. The segment's clock gate is a
latch-based ICG whose latch is open while ``clk_i`` is low, so the enable of a
cycle gates the edge that ends it. In a cycle with ``seg_se_o`` high the edge
shifts every chain by one cell: cell 0 of chain ``c`` takes
``scan_in_o[c]`` of that cycle, cell ``i`` takes cell ``i-1``, and the
controller samples ``scan_out_i[s][c]`` (the last cell of chain ``c``) at the
same edge. Such a cycle is a strobe. A cycle with ``seg_clk_en_o`` high and
``seg_se_o`` low is a capture pulse. ``seg_clk_en_o`` is high only in strobes
and capture pulses of the segment under test.

At most one segment is under test. A segment that is not under test has
``seg_test_o``, ``seg_clk_en_o``, ``seg_se_o``, ``seg_xb_o`` and
``seg_iso_o`` low, and ``seg_rst_no`` high except while POST holds it in
reset.

The value of ``scan_in_o`` outside strobes is unspecified.

One test
~~~~~~~~

A test runs one entry on one segment ``s`` with longest chain ``L``
(``seg_len[s]``), divider ``D``, gap ``G``, ``C`` capture pulses (1, or 2
for launch-off-capture) and ``P`` patterns. Cycle ``I`` is the first cycle in
which ``seg_iso_o[s]`` is high, and a signal "rises at ``n``" is high from
cycle ``n`` on.

.. table::

   ============================ ================================================
   cycle                        event
   ============================ ================================================
   ``I``                        ``seg_iso_o`` and ``seg_xb_o`` rise
   ``I+1``                      ``seg_test_o`` rises
   ``I+2``                      ``seg_rst_no`` rises if POST held it low
   ``I+3``, ``I+4``             settle
   ``A = I+5``                  ``seg_se_o`` rises: the load begins
   ``A+G+k*D+D-1``              strobe ``k`` of the load, ``k`` = 0 to ``L-1``
   ``B(p) = A+G+L*D+(p-1)*T``   pattern ``p`` (1 to ``P``) begins, ``seg_se_o``
                                falls, ``T = L*D+2G+C``
   ``B(p)+G`` to ``B(p)+G+C-1`` capture pulses
   ``B(p)+G+C``                 ``seg_se_o`` rises
   ``B(p)+2G+C+k*D+D-1``        strobe ``k`` of the unload of pattern ``p``
   ``E = A+G+L*D+P*T``          ``seg_se_o`` falls
   ``E+1``                      ``seg_rst_no`` falls for ``R`` cycles
   ``E+2``                      ``seg_test_o`` falls
   ``E+R+1``                    ``seg_rst_no`` rises
   ``E+R+3``                    ``seg_iso_o`` and ``seg_xb_o`` fall
   ============================ ================================================

A pattern therefore takes exactly ``L*D+2G+C`` cycles and the load
``G+L*D``. The strobes of a group of ``D`` cycles fall in its last cycle.
Only a dump run (below) and an abort change this sequence. The segment is
never released with test state in its flops, because its reset follows the
last strobe. A segment that POST holds in reset is released at ``I+2``, when
its clocks are already gated.

Pattern source
~~~~~~~~~~~~~~

The PRPG is a 32-bit LFSR in internal-XOR form. Its state is a polynomial
over GF(2) of degree below 32, bit ``k`` the coefficient of ``x^k``, and a
step multiplies it by ``x`` modulo ``p(x) = x^32 + x^22 + x^2 + x + 1``
(``prpg_poly`` 32'h0040_0007, primitive)::

   next = {state[30:0], 1'b0} ^ (state[31] ? prpg_poly : 32'h0)

The state takes the seed at the start of the load and steps once per strobe.
At strobe ``j`` of the test (``j`` counts every strobe of the load and the
unloads from 0), with state ``S(j) = seed * x^j mod p``, the bit shifted into
chain ``c`` is the parity of ``S(j) & TAP[c]``. Row ``TAP[c]`` of the phase
shifter has bit ``k`` set when the coefficient of ``x^31`` in
``x^(k + c*2^26) mod p`` is one, so chain ``c`` sees the sequence of bit 31
of chain 0 ``c*2^26`` steps later and no two chains overlap within a test of
at most 1024 times 65,536 strobes. The table, its generator and its rows for
64 chains are given in ``doc/lbist_taps.rst``.

Response side
~~~~~~~~~~~~~

The MISR is ``misr_w`` bits in the same internal-XOR form with ``misr_poly``
(32'h04C1_1DB7 in every shipped configuration, primitive). It clears at the
start of the load and takes one word in the cycle after each strobe of an
unload. The strobes of the load carry the segment's functional state and are
never compacted. For the slice ``v`` sampled at a strobe (``v[c]`` =
``scan_out_i[s][c]``) and the entry's chain mask ``m`` (bit ``c`` set removes
chain ``c``)::

   u[c]  = v[c] & ~m[c]
   in[b] = XOR of u[c] over every chain c with c mod misr_w == b
   next  = {misr[misr_w-2:0], 1'b0} ^ (misr[misr_w-1] ? misr_poly : 0) ^ in

After the last strobe of pattern ``P`` the MISR holds the signature, which is
compared with the entry's. The signature register and the compare use the
low ``misr_w`` bits.

Dump runs
~~~~~~~~~

An entry with DUMP set, run by software, also writes every masked slice ``u``
of the unload of pattern ``P`` into the dump FIFO, with its strobe index ``k``
(0 to ``L-1``). In that unload a strobe is held back while the FIFO could
not take its slice, so the unload takes at least ``L*D`` cycles and its
exact length depends on the reads. No slice is dropped or repeated. The test
then ends as any other, but the run, and its quiesce window, end only when
the FIFO is empty after the segment's ``seg_iso_o`` has fallen. POST and
slices ignore DUMP.

Test-data ROM
-------------

The ROM holds up to ``entries`` entries for each segment. A request is one
cycle with ``rom_req_o.valid`` high and a word address. The ROM answers each
request with exactly one cycle of ``rom_rsp_i.valid``, at least one cycle
after the request and in request order, with the data word and an error flag.
It takes a request in every cycle. The controller reads the six words of an
entry with six requests in consecutive cycles and waits for all six
responses, also when one of them has an error. The ROM shares ``rst_ni``: a
reset drops every request in flight, and no response is given after the
reset to a request made before it.

.. table::

   ========== ===========================================
   address    content
   ========== ===========================================
   9:7        segment
   6:3        entry index
   2:0        word of the entry
   ========== ===========================================

.. table::

   ====== =====================================================================
   word   content
   ====== =====================================================================
   0      [15:0] ``P``, [19:16] ``D`` (1, 2, 4 or 8), [22:20] ``G`` (1 to 7),
          [23] LOC (two capture pulses), [24] DUMP, [30] LAST, [31] VALID;
          other bits ignored
   1      seed
   2      chain mask, chains 31 to 0
   3      chain mask, chains 63 to 32
   4      expected signature, bits 31:0
   5      expected signature, bits 63:32
   6, 7   not read
   ====== =====================================================================

The list of a segment runs from entry 0 to the first entry with LAST set, or
to entry ``entries-1``. An entry is illegal when VALID is clear, the seed is
zero, ``P`` is zero, ``D`` is not 1, 2, 4 or 8, or ``G`` is zero. An entry 0
with VALID clear is an empty list. Chain mask bits of chains at or above
``NC``, and signature bits at or above ``misr_w``, are ignored.

The entry registers ``ENTRY0`` to ``ENTRY5`` hold one entry in the same
format for software runs.

Outcomes
--------

.. table::

   ============= ========================================== =======================================
   outcome       when                                       effect
   ============= ========================================== =======================================
   PASS (1)      signature equal                            record
   FAIL (2)      signature differs                          record, ``lbist_err_o``,
                                                            ``eng_fence_o``, ``EVENT.FAIL``
   NOT_RUN (3)   a ROM error on a word of the entry, an     record without signature,
                 illegal entry or an empty list             ``lbist_err_o``, ``eng_fence_o``,
                                                            ``EVENT.FAIL``
   ABORTED (4)   software abort                             record without signature if the
                                                            segment was isolated,
                                                            ``EVENT.ABORTED``
   DEFERRED (5)  every enabled segment live at the          no record, ``DEFER_CNT`` for slices
                 acknowledge, the run's segment live, or a
                 quiesce time-out
   ============= ========================================== =======================================

A test that reaches the compare writes its segment's record: ``STATUS``,
the signature, and for a FAIL the fail count and ``FAIL_ENTRY``. NOT_RUN
writes the status, the fail count and ``FAIL_ENTRY``. ABORTED of an
isolated segment writes the status only. Nothing else writes a record.
``lbist_err_o`` and ``eng_fence_o`` stay high until
software clears them through ``ERR``. Every later FAIL or NOT_RUN raises them
again, also one decided in the cycle in which the clear acts.

The outcome of a test is decided in the cycle in which its ``seg_iso_o``
falls (``E+R+3``), and a NOT_RUN in the cycle after the sixth response of
the entry, with the segment not isolated. A DEFERRED is decided in the cycle
after the acknowledge, or in the cycle in which the time-out expires. The
record, ``RUN_STATUS``, the events and the counters change at the end of the
deciding cycle, so ``lbist_err_o`` and ``eng_fence_o`` rise in the next
cycle. When the abort or time-out of a waiting software run is decided in
the same cycle as the result of another run, it is given one cycle later.

POST
----

With ``lbist_post_en_i`` high, every ``seg_rst_no`` stays low from reset
until the segment's first test, and POST tests segments 0 to ``NSEG-1`` in
order, each with every entry of its list. The first test of a segment
releases its reset at ``I+2``. A NOT_RUN ends the segment's list and POST
goes on with the next segment. The entry after the current one is fetched
while the current test runs, so back-to-back tests of POST cost no fetch. A
fetched entry is judged only in the cycle after the running test has ended
(its ``seg_iso_o`` fallen): a legal entry raises its ``seg_iso_o`` in that
cycle, and an illegal or unreadable one is decided as NOT_RUN in it, so
records and outcomes follow the order of the tests. When the last test has
ended or the last NOT_RUN is decided, POST is over: in the next cycle
``logic_ready_o`` rises, ``STATUS.POST_BUSY`` falls, ``EVENT.POST_DONE`` is
set, and every segment still held leaves reset. ``POST_RESULT`` gives the
segments with a FAIL or NOT_RUN and the segments whose list POST has
finished (every segment after a whole POST). POST leaves the segments' next
slice entries at 0.

With the strap low, ``seg_rst_no`` and ``logic_ready_o`` rise in the third
cycle after the release of ``rst_ni`` (the release edge is the end of cycle
0, so they are high from cycle 2 on) and no test is run. ``POST_RESULT``
then reads zero and ``EVENT.POST_DONE`` is not set.

The fixed cost of one test is the number of cycles up to the fall of its
``seg_iso_o``, less ``P*(L*D+2G+C)``, counted from the release of ``rst_ni``
for the first test of POST, from the fall of the previous test's
``seg_iso_o`` or the previous NOT_RUN decision, whichever is later, for a
later test of POST, and from the first cycle in which ``qsc_ack_i`` is high
for a slice or a software run. When the ROM answers each word within four
cycles it is at most ``L*D+2G+64`` for ``R`` up to 16, which holds in every
shipped configuration, and at most ``L*D+G+R+48`` in general. Dump runs,
which wait for the reads, are not bound by it.

Quiesce handshake and slices
----------------------------

After POST every test takes place inside a quiesce window that the job
scheduler grants. The handshake is the memory BIST's four-phase protocol:
the block raises ``qsc_req_o``, the job scheduler raises ``qsc_ack_i`` at a
job boundary and starts no job until the request falls, the block tests,
drops the request, and the job scheduler drops the acknowledge. A new request
rises only after the acknowledge has been seen low. ``seg_live_i`` is sampled
in the cycle in which ``qsc_ack_i`` is first seen high (the edge at which it
is first sampled high).

A request is never withdrawn before its acknowledge. With the request first
high in cycle ``r``, an acknowledge first seen high by cycle
``r + QSC_TIMEOUT`` is a grant. Otherwise the time-out expires at the end of
that cycle. ``EVENT.QSC_TIMEOUT`` is then set and the time-out counted, a
slice ends as DEFERRED at once, and the request stays high until the
acknowledge rises. That grant is released unused, and the request falls in
the next cycle. ``QSC_TIMEOUT`` of zero disables the time-out. After an ``rst_ni``
reset the first request rises only when the acknowledge has been low for
``QSC_TIMEOUT`` cycles in a row (at least one). A write of ``QSC_TIMEOUT``
takes effect from the next cycle, also for a wait under way.

The request falls in the cycle after the run's decision: after its test's
``seg_iso_o`` has fallen and, for a dump run, the FIFO is empty, after the
NOT_RUN decision, or in the cycle after the acknowledge when the window is
not used. When the acknowledge does not fall within ``QSC_TIMEOUT`` cycles
of the fall of the request (or, after reset, of the first cycle), the
``QSC_TIMEOUT`` event is set and counted once, and the block goes on
waiting, as in the memory BIST.

The slicing timer counts ``clk_i`` cycles after POST while ``SLICE_PERIOD``
is non-zero, ``SEG_EN`` is non-zero and no slice is due or running. When it
reaches ``SLICE_PERIOD`` a slice becomes due and the count restarts from zero
when that slice ends. A write of ``SLICE_PERIOD`` restarts the count. At the
acknowledge of a slice's window the block takes the first segment, in
rotation from the one after the last slice's segment (segment 0 after
reset), that is enabled in ``SEG_EN`` and not live, and runs that segment's
next entry. Its next entry then moves on through the list and back to entry
0 after the last one or after a NOT_RUN. If no enabled segment is free the
window is given back unused and the slice is DEFERRED.

Every deferred slice increments ``DEFER_CNT.DEFERRED``. Eight deferred
slices in a row set ``EVENT.DEFER`` and restart the run of eight. A slice
that runs a test ends the run of deferrals.

A waiting software run and a due slice are sampled in every cycle in which
the handshake is free, and the software run is served first. ``SEG_EN`` and
``seg_live_i`` are sampled together at the acknowledge.

Software runs
-------------

A write of ``CTRL.START`` starts a software run on segment ``RUN_CFG.SEG``
with entry ``RUN_CFG.ENTRY`` of the ROM, or with the entry registers when
``RUN_CFG.FROM_REGS`` is set. The start loads ``RUN_STATUS`` with BUSY set,
OUTCOME zero, DONE clear and SEG, ENTRY and FROM_REGS from ``RUN_CFG``, and
clears the run signature. The run waits for a window as above. At the
acknowledge a live segment ends the run as DEFERRED. Otherwise the entry is
fetched (from the ROM, or copied from the registers) and run. At its end
``RUN_STATUS`` gives the outcome with DONE set and BUSY clear, ``RUN_SIG``
the signature of a test that reached the compare, and ``EVENT.RUN_DONE`` is
set, whatever the outcome. A software run on a segment not enabled in
``SEG_EN`` is allowed. ``FAIL_ENTRY`` of a run takes ``RUN_CFG.ENTRY``,
also for a run from the entry registers.

A software run whose START acts at the end of cycle ``n`` and that has seen
no acknowledge of its own by cycle ``n+1+QSC_TIMEOUT`` ends as DEFERRED in
that cycle, also when the handshake is still held by
an earlier request or waits for an acknowledge to fall. Its request, if it
has risen, stays high until the acknowledge and that grant is released
unused. ``EVENT.QSC_TIMEOUT`` and ``DEFER_CNT.TIMEOUTS`` count only the
handshake's own time-outs.

Aborts
~~~~~~

``CTRL.ABORT`` acts on a software run and is ignored otherwise. An abort
written in the access phase whose first cycle is ``n`` acts in cycle
``a = n+1`` (the cycle in which ``pready_o`` is high), and its outcome
depends on where the run is in that cycle.

.. table::

   ================================ =========================================================
   the run is in cycle ``a``        effect of the abort
   ================================ =========================================================
   waiting for its window, in the   ABORTED at once, no record; a request that has risen
   cycle of the acknowledge, or in  stays until the acknowledge and that grant is released
   the cycle in which its time-out  unused
   expires
   in the cycle after an            ignored, the run ends DEFERRED
   acknowledge that found its
   segment live
   fetching its entry               ABORTED in the cycle after the sixth response, no
                                    record, the window is released
   isolating (``I`` to ``I+4``)     cycle ``a`` is taken as ``E`` and the release follows
                                    (``seg_test_o`` does not rise if ``a`` is ``I``),
                                    ABORTED, status recorded
   in the load or the patterns      the test stops after the first strobe in or after cycle
                                    ``a``, even if it is the last strobe of the test: the
                                    cycle after that strobe is ``E``, ABORTED, status
                                    recorded
   stalled in a dump unload         the stalled cycle ``a`` stands for the stopping strobe,
                                    so ``E`` is ``a+1``, ABORTED, status recorded
   past the last strobe             ignored, the compare gives the outcome
   ================================ =========================================================

Every abort of a dump run that acts before the run's end flushes the dump
FIFO, together with the slices still on their way to it. Past the last
strobe it flushes the FIFO and ends the run once the segment is released,
with the outcome of the compare. A START and an ABORT in one ``CTRL`` write
with no run active start a run and ignore the abort.

Dump FIFO
~~~~~~~~~

``DUMP_INFO`` shows the slice at the head of the FIFO with its index and
``VALID``, and ``DUMP0`` and ``DUMP1`` its bits. Reading them does not pop.
A write of ``DUMP_POP`` with bit 0 set removes the head, and is ignored when
the FIFO is empty. Software reads ``DUMP_INFO``, ``DUMP0`` and ``DUMP1`` and
then pops, so a read lost to a TAP reset is made again on the same head, and
a gap in the indices shows a lost pop. A pop and a read that meet are ordered
as the concurrent-request rule says. A new start flushes the FIFO.

Register map
------------

Offsets are byte addresses. Reserved bits read zero and ignore writes.
``RW`` bits read back what was written. ``W1`` bits act when written with one
and read zero. ``W1C`` bits clear when written with one. An APB write acts at
the end of the first cycle of its access phase. A bit that the block sets in
the cycle in which a write clears it stays set.

.. table::

   ========== ================ ====== ======================================================
   offset     name             access content
   ========== ================ ====== ======================================================
   0x000      ``ID``           RO     32'h434D_4C01
   0x004      ``CTRL``         W1     [0] START, [1] ABORT
   0x008      ``RUN_CFG``      RW     [2:0] SEG, [7:4] ENTRY, [8] FROM_REGS
   0x00C      ``STATUS``       RO     [0] RUN_BUSY, [1] POST_BUSY, [2] LOGIC_READY,
                                      [3] ERR, [4] FENCE, [5] WINDOW (``qsc_req_o``),
                                      [6] SLICE_BUSY, [7] TEST_BUSY, [10:8] TEST_SEG,
                                      [11] DUMP_BUSY
   0x010      ``EVENT``        W1C    [0] RUN_DONE, [1] FAIL, [2] ABORTED, [3] DEFER,
                                      [4] QSC_TIMEOUT, [5] POST_DONE, [6] CMD_REJECT,
                                      [7] SLICE_DONE
   0x014      ``IRQ_EN``       RW     one enable per ``EVENT`` bit
   0x018      ``RUN_STATUS``   RO     [2:0] OUTCOME, [3] DONE, [4] BUSY, [10:8] SEG,
                                      [15:12] ENTRY, [16] FROM_REGS
   0x01C      ``RUN_SIG0``     RO     signature of the last software run, bits 31:0
   0x020      ``RUN_SIG1``     RO     bits 63:32
   0x024      ``ERR``          W1C    [0] ERR (``lbist_err_o``), [1] FENCE (``eng_fence_o``)
   0x028      ``SLICE_PERIOD`` RW     [23:0] cycles between slices, 0 off, reset 0
   0x02C      ``QSC_TIMEOUT``  RW     [15:0] cycles, 0 off, reset 1024
   0x030      ``SEG_EN``       RW     one bit per segment for slicing, reset all ones
   0x034      ``DEFER_CNT``    RO     [15:0] DEFERRED slices, [31:16] TIMEOUTS, saturating
   0x038      ``POST_RESULT``  RO     [7:0] FAILED, [15:8] TESTED, [16] DONE
   0x040      ``ENTRY0``       RW     entry word 0, up to ``ENTRY5`` at 0x054
   0x060      ``DUMP_INFO``    RO     [10:0] INDEX, [18:16] COUNT, [31] VALID
   0x064      ``DUMP0``        RO     head slice, chains 31 to 0
   0x068      ``DUMP1``        RO     head slice, chains 63 to 32
   0x06C      ``DUMP_POP``     W1     [0] POP
   0x080+16s  ``SEG_STATUS``   RO     segment ``s``: [2:0] STATUS, [7:4] FAIL_ENTRY,
                                      [11:8] NEXT_ENTRY, [31:16] FAIL_CNT (saturating)
   0x084+16s  ``SEG_SIG0``     RO     segment ``s``: last signature, bits 31:0
   0x088+16s  ``SEG_SIG1``     RO     bits 63:32
   ========== ================ ====== ======================================================

Outcome and status codes are those of the outcomes table, with 0 for none.
``SEG_STATUS`` and the signatures of segments at or above ``NSEG`` and
offset 0x08C+16s are unmapped. ``irq_o`` is high while ``EVENT & IRQ_EN`` is
non-zero. ``EVENT.FAIL`` is set by every FAIL and NOT_RUN, whatever started
the test. ``EVENT.ABORTED`` and ``EVENT.RUN_DONE`` are set by software runs,
``EVENT.SLICE_DONE`` by a slice whose test reached the compare.
``SEG_EN`` bits at or above ``NSEG`` read zero. ``STATUS.SLICE_BUSY`` is
high while the window of a slice is requested or held, and
``STATUS.DUMP_BUSY`` from the first isolation cycle of a dump run to its
end. When the FIFO is empty in the last cycle in which ``seg_iso_o`` is high,
or an abort acts in or before that cycle, it falls with ``seg_iso_o``, one
cycle before RUN_BUSY, and otherwise with RUN_BUSY. A slice that ends NOT_RUN is not deferred and ends a run of
deferrals.

Refused accesses
~~~~~~~~~~~~~~~~

A refused access changes nothing, answers with ``PSLVERR`` (or the access
error bit on the TAP side) and sets ``EVENT.CMD_REJECT``. The following are
refused:

* an access to an unmapped offset, a write to a read-only register, or a
  write with ``pstrb_i`` other than 4'hF;
* a write to ``CTRL`` with START set while a software run is active, while
  ``logic_ready_o`` is low, or with ``RUN_CFG.SEG`` at or above ``NSEG``, or
  with ``RUN_CFG.ENTRY`` at or above ``entries`` when FROM_REGS is clear, or
  with FROM_REGS set and an illegal entry in ``ENTRY0`` to ``ENTRY5``;
* a write to ``RUN_CFG`` or to ``ENTRY0`` to ``ENTRY5`` while a software run
  is active.

A refused ``CTRL`` write acts on none of its bits. ABORT with no software
run active is ignored without error.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

When an APB access and a bridge access reach the register file in the same
cycle, the APB access is served first and the bridge access in a later cycle.
Both see the same rules, so of two starts that meet the first is accepted and
the second refused.

TAP
---

The TAP is an IEEE 1149.1 controller with a 4-bit instruction register.

.. table::

   ========= =========== =========================================
   code      name        data register
   ========= =========== =========================================
   4'b0001   IDCODE      32-bit identification, reset instruction
   4'b0110   LBIST_IJTAG the SIB network
   others    BYPASS      1 bit
   ========= =========== =========================================

Capture-IR loads 4'b0101. Test-Logic-Reset, entered by ``trst_ni`` or by five
TCK cycles with TMS high, selects IDCODE and closes the SIBs.

Under LBIST_IJTAG the data register is a chain of two SIBs, each with its
segment, with the same SIB rules and bit order as the memory BIST's network.

.. table::

   ========== ================ =======================================
   position   element          length
   ========== ================ =======================================
   1          SIB status       1
   2          status segment   16, when SIB status is open
   3          SIB access       1
   4          access segment   44, when SIB access is open
   ========== ================ =======================================

Status segment (captured at Capture-DR):

.. table::

   ====== ============== ==========================================================
   bit    name           meaning
   ====== ============== ==========================================================
   0      BUSY           a bridge access is in flight, or TARGET_READY is set
                         and the bridge's link is not yet back (TCK side)
   1      TARGET_READY   the engine domain is out of reset (synchronized)
   2      ACC_ERR        the last access was refused, aborted or answered with
                         an error
   3      RUN_BUSY       snapshot of ``RUN_STATUS.BUSY``
   4      RUN_DONE       snapshot of ``RUN_STATUS.DONE``
   5      RUN_PASS       ``RUN_STATUS.OUTCOME`` is PASS
   6      RUN_FAIL       ``RUN_STATUS.OUTCOME`` is FAIL or NOT_RUN
   7      LOGIC_READY    snapshot of ``STATUS.LOGIC_READY``
   8      POST_BUSY      snapshot of ``STATUS.POST_BUSY``
   9      ERR            snapshot of ``STATUS.ERR``
   12:10  SEG            snapshot of ``RUN_STATUS.SEG``
   13     SNAP_VALID     a status snapshot has arrived since the last TAP reset
   15:14  reserved       zero
   ====== ============== ==========================================================

Bits 3 to 12 come from one snapshot taken in a single ``clk_i`` cycle. The
access segment and the bridge are those of the memory BIST: GO, WRITE, a
10-bit word address and 32 data bits, with BUSY and ACC_ERR, the
target-ready wait, and TRST clearing the request and BUSY but never the
request fields. A dump read through the TAP is three register reads and a
pop, so a read lost to a TAP reset is read again from the same head.
