Interface specification
=======================

Colesberg-MBIST is placed between one DEFLATE engine and its 24 SRAM
macros. Every macro port passes through a collar in the block, so the engine
reaches its memories through the block and the macros hang off the block's
macro-side ports. This document gives what is seen at the ports and in the
registers. Sizes are those of the default configuration (``CMB_CFG_DEFAULT``
in ``cmb_pkg``).

Macros
------

.. table::

   ========= ===== ============ ========= =============== ====================
   kind      count macro index  logical   physical        port type
   ========= ===== ============ ========= =============== ====================
   history   16    0 to 15      2048 x 72 2048 x 73       one read, one write
   hash head 4     16 to 19     1024 x 64 1024 x 65       one read/write
   Huffman   4     20 to 23     512 x 36  512 x 37        one read/write
   ========= ===== ============ ========= =============== ====================

History macro ``i`` is bank ``i % 2`` of stream ``i / 2``. Physical bit ``W``
of a macro of logical width ``W`` is its spare IO column. Each macro also has
two spare rows, held in its collar.

Clocks and resets
-----------------

``clk_i`` is the engine clock (480 MHz) and ``rst_ni`` its active-low
asynchronous reset, released synchronously to ``clk_i``. ``tck_i`` (up to
50 MHz, asynchronous to ``clk_i``) clocks the TAP, with ``trst_ni``. The APB
slave, the collars and every test unit are in the ``clk_i`` domain and are
reset by ``rst_ni``.

.. table::

   ============================ ==================================================
   event                        effect
   ============================ ==================================================
   ``rst_ni`` asserted alone    All engine-domain state returns to reset: runs
                                stop, remap entries clear, registers take their
                                reset values. The TAP side sees target-ready
                                fall within three TCK cycles, aborts an access
                                in flight (access error set, busy cleared) and
                                launches none until target-ready is back and
                                BUSY has cleared.
                                Target-ready rises again only after the TAP
                                side has seen it low, so a reset of a single
                                cycle is seen too.
   ``rst_ni`` released          The budget is loaded from ``post_budget_i``, the
                                fuses are read, then POST runs (``post_en_i``
                                high) or the block waits for the release bit.
                                APB transfers are served from the first cycle.
   ``trst_ni`` asserted alone   The TAP goes to Test-Logic-Reset, the SIBs close,
                                busy and the bridge request clear. Runs, repairs
                                and the register file are untouched. An access
                                that the engine half had already taken completes
                                once. No access is created by the reset.
   ============================ ==================================================

The contents of the macros and of their spare rows are not kept across an
``rst_ni`` reset. The engine shares
this reset and abandons every job with it, so the history and the tables are
scratch data: POST overwrites them, and a word that the transparent tester
had complemented stays complemented. After reset the engine reads no word
that it has not written since, and the contents of a word it has not written
are unspecified. The quiesce handshake also restarts, as its own section
describes.

While ``rst_ni`` is low, ``pready_o`` is low, the engine read data ports read
zero and the macro ports are idle.

Ports
-----

Clocks, resets and straps
~~~~~~~~~~~~~~~~~~~~~~~~~

.. table::

   =================== === ===== =====================================================
   port                dir width description
   =================== === ===== =====================================================
   ``clk_i``           in  1     engine clock
   ``rst_ni``          in  1     engine-domain reset, active low
   ``tck_i``           in  1     TAP clock
   ``trst_ni``         in  1     TAP reset, active low
   ``post_en_i``       in  1     static strap: run POST after the fuse load
   ``post_budget_i``   in  4     static strap: POST budget; 0 or above ``max_active``
                                 selects ``max_active``
   =================== === ===== =====================================================

TAP
~~~

.. table::

   ============ === ===== =============================================
   port         dir width description
   ============ === ===== =============================================
   ``tms_i``    in  1     test mode select, sampled on rising TCK
   ``tdi_i``    in  1     test data in, sampled on rising TCK
   ``tdo_o``    out 1     test data out, changes on falling TCK
   ``tdo_oe_o`` out 1     high in Shift-IR and Shift-DR
   ============ === ===== =============================================

``tms_i``, ``tdi_i`` and the release of ``trst_ni`` must be settled 30% of
the TCK period after the falling edge of TCK (6 ns at 50 MHz), and ``tdo_o``
is valid 10% of the period after the falling edge that launches it (2 ns).
The hub's link ports are timed to the same figures.

APB4 slave
~~~~~~~~~~

.. table::

   ============== === ===== ===========================================
   port           dir width description
   ============== === ===== ===========================================
   ``psel_i``     in  1
   ``penable_i``  in  1
   ``pwrite_i``   in  1
   ``paddr_i``    in  12    byte address, bits 1:0 ignored
   ``pwdata_i``   in  32
   ``pstrb_i``    in  4     a write with a strobe other than 4'hF is refused
   ``pprot_i``    in  3     ignored
   ``prdata_o``   out 32    zero for writes and refused reads
   ``pready_o``   out 1
   ``pslverr_o``  out 1     valid with ``pready_o``
   ============== === ===== ===========================================

Every transfer takes one wait state (``pready_o`` rises in the second cycle
of the access phase). A transfer whose setup phase falls in reset takes two.

Fuse box
~~~~~~~~

.. table::

   ================= === ===== ========================================
   port              dir width description
   ================= === ===== ========================================
   ``fuse_req_o``    out 1     request, held until ``fuse_ack_i``
   ``fuse_addr_o``   out 5     macro index, stable while requested
   ``fuse_ack_i``    in  1     one-cycle acknowledge
   ``fuse_data_i``   in  32    fuse word, valid with the acknowledge
   ``fuse_err_i``    in  1     read error, valid with the acknowledge
   ================= === ===== ========================================

Job scheduler, ECC and error outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. table::

   =================== === ===== ===================================================
   port                dir width description
   =================== === ===== ===================================================
   ``qsc_req_o``       out 1     quiesce request
   ``qsc_streams_o``   out 8     streams of the request, stable while requested
   ``qsc_tables_o``    out 1     hash and Huffman tables requested, stable while
                                 requested
   ``qsc_ack_i``       in  1     quiesce acknowledge
   ``stream_live_i``   in  8     history of the stream is live for a continued job
   ``ecc_ce_i``        in  24    one-cycle correctable ECC event per macro
   ``ecc_ue_i``        in  24    one-cycle uncorrectable ECC event per macro
   ``mem_ready_o``     out 1     engine accesses are served
   ``mce_o``           out 1     machine-check-class error, sticky
   ``stream_fence_o``  out 8     stream fenced, equal to ``FENCE``
   ``job_retry_o``     out 8     one-cycle retry of the stream's job
   ``irq_o``           out 1     OR of the enabled event bits
   =================== === ===== ===================================================

Engine side of the collars
~~~~~~~~~~~~~~~~~~~~~~~~~~

Arrays are packed, index 0 is macro 0 of the class. History macro ``i`` is
macro ``i``, hash-head macro ``i`` is macro ``16 + i`` and Huffman macro ``i``
is macro ``20 + i``.

.. table::

   ========================== === ========== ==========================
   port                       dir width      description
   ========================== === ========== ==========================
   ``eng_hist_re_i``          in  16         read enable
   ``eng_hist_raddr_i``       in  16 x 11    read row
   ``eng_hist_rdata_o``       out 16 x 72    read data, cycle after the read
   ``eng_hist_we_i``          in  16         write enable
   ``eng_hist_waddr_i``       in  16 x 11    write row
   ``eng_hist_wdata_i``       in  16 x 72    write data
   ``eng_hash_cs_i``          in  4          access enable
   ``eng_hash_we_i``          in  4          write (with ``cs``)
   ``eng_hash_addr_i``        in  4 x 10     row
   ``eng_hash_wdata_i``       in  4 x 64     write data
   ``eng_hash_rdata_o``       out 4 x 64     read data, cycle after the read
   ``eng_huff_cs_i``          in  4          access enable
   ``eng_huff_we_i``          in  4          write (with ``cs``)
   ``eng_huff_addr_i``        in  4 x 9      row
   ``eng_huff_wdata_i``       in  4 x 36     write data
   ``eng_huff_rdata_o``       out 4 x 36     read data, cycle after the read
   ========================== === ========== ==========================

Macro side of the collars
~~~~~~~~~~~~~~~~~~~~~~~~~

.. table::

   ========================== === ========== ==========================
   port                       dir width      description
   ========================== === ========== ==========================
   ``mem_hist_re_o``          out 16         read enable
   ``mem_hist_raddr_o``       out 16 x 11    read row
   ``mem_hist_rdata_i``       in  16 x 73    read data, cycle after the read
   ``mem_hist_we_o``          out 16         write enable
   ``mem_hist_waddr_o``       out 16 x 11    write row
   ``mem_hist_wdata_o``       out 16 x 73    write data
   ``mem_hash_cs_o``          out 4          access enable
   ``mem_hash_we_o``          out 4          write
   ``mem_hash_addr_o``        out 4 x 10     row
   ``mem_hash_wdata_o``       out 4 x 65     write data
   ``mem_hash_rdata_i``       in  4 x 65     read data
   ``mem_huff_cs_o``          out 4          access enable
   ``mem_huff_we_o``          out 4          write
   ``mem_huff_addr_o``        out 4 x 9      row
   ``mem_huff_wdata_o``       out 4 x 37     write data
   ``mem_huff_rdata_i``       in  4 x 37     read data
   ========================== === ========== ==========================

Macro timing
------------

A macro samples its inputs on the rising edge of ``clk_i``. Read data is
valid in the next cycle and holds until the next read on that port. On a
two-port macro, a read and a write to one row in the same cycle return the
old data. A one-port macro reads when ``cs`` is high and ``we`` low, and
writes when both are high.

Engine access
-------------

A read issued by the engine in cycle ``t`` returns its data on the engine
read data port in cycle ``t+1``. In functional mode the collar adds no
cycle. The read data port is defined only in the cycle after a read.

Data passes a column shift. With a valid column entry ``c``, logical bit
``j`` is stored in physical bit ``j`` for ``j < c`` and in physical bit
``j+1`` for ``j >= c``. Without one, logical bit ``j`` is stored in physical
bit ``j`` and physical bit ``W`` receives a copy of logical bit ``W-1``.
A row named by a valid remap entry ``k`` is served by spare row ``k``. A
write to it writes the spare row and, harmlessly, the macro row. A read of it
returns the spare row. A read and a write of one remapped row in one cycle
return the old data, as the macro does.

An engine access is performed only in functional mode and in transparent
mode. In every other case it is dropped: a read returns zero in
the next cycle, a write changes nothing, the macro's bit in ``PROTO_ERR`` is
set and the ``PROTO_ERR`` event is raised. Before ``mem_ready_o`` rises every
engine access is dropped this way. During a March run the macros of the run
drop engine accesses. Macros outside the run keep serving the engine, and the
order of engine and test accesses to different macros is free.

Register map
------------

The register file answers on APB and through the TAP bridge. Offsets are byte
addresses. Reserved bits read zero and ignore writes. ``RW`` bits read back
what was written. ``W1`` bits act when written with one and read zero.
``W1C`` bits clear when written with one. A read/write register or field
whose reset value is not given resets to zero, and ``BUDGET`` is loaded from
``post_budget_i`` as the POST section describes.
An APB write acts at the end of the first cycle of its access phase, one
cycle before ``pready_o`` rises. A write of ``FENCE_SET``, ``FENCE_CLR`` or
``MCE`` acts one cycle later, at the end of the cycle in which ``pready_o``
is high. A bit that the block sets at the end of the cycle in which a write
clears it stays set, in ``EVENT``, ``PROTO_ERR`` and ``MCE`` alike, so no
event is lost.

.. table::

   ======== ============== ====== ==================================================
   offset   name           access content
   ======== ============== ====== ==================================================
   0x000    ``ID``         RO     32'h434D_4201
   0x004    ``CTRL``       W1/RW  [0] START, [1] ABORT, [2] RELEASE (W1);
                                  [3] LOCK (RW)
   0x008    ``RUN_CFG``    RW     [0] STOP_ON_FAIL, [1] PHYS, [2] BUILTIN
   0x00C    ``STATUS``     RO     see below
   0x010    ``EVENT``      W1C    see below
   0x014    ``IRQ_EN``     RW     one enable per ``EVENT`` bit
   0x018    ``BUDGET``     RW     [3:0] active macros in a POST wave, 1 to 8
   0x01C    ``MASK``       RW     [23:0] macros of a software run
   0x020    ``SKIP``       RW     [15:0] skip count ``k`` of stop-on-fail
   0x024    ``ADDR_LO``    RW     [11:0] first row of a software run, reset 0
   0x028    ``ADDR_HI``    RW     [11:0] last row of a software run, reset 4095
   0x02C    ``CMP_MASK0``  RW     bits 31:0 of the compare mask (1: not compared)
   0x030    ``CMP_MASK1``  RW     bits 63:32
   0x034    ``CMP_MASK2``  RW     [8:0] bits 72:64
   0x038    ``RUN_FAILS``  RO     [15:0] failing compares counted by the last
                                  software run, saturating
   0x03C    ``CAP_INFO``   RO     [4:0] macro, [8:5] element, [10:9] op,
                                  [23:12] row, [31] valid
   0x040    ``CAP_EXP0``   RO     expected word of the capture, bits 31:0
   0x044    ``CAP_EXP1``   RO     bits 63:32
   0x048    ``CAP_EXP2``   RO     [8:0] bits 72:64
   0x04C    ``CAP_READ0``  RO     read word of the capture, bits 31:0
   0x050    ``CAP_READ1``  RO     bits 63:32
   0x054    ``CAP_READ2``  RO     [8:0] bits 72:64
   0x058    ``MACRO_FAIL`` RO     [23:0] sticky fail flag of each collar
   0x05C    ``PROTO_ERR``  W1C    [23:0] dropped engine access, per macro
   0x060    ``FUSE_ERR``   RO     [23:0] fuse word of the macro had an error
   0x080    ``PROG0``      RW     [13:0] March element 0 (layout below)
   ...      ...            ...    ...
   0x0BC    ``PROG15``     RW     March element 15
   0x100    ``FAIL_CNT0``  RO     [7:0] saturating fail count of collar 0
   ...      ...            ...    one word per macro, to 0x15C
   0x180    ``REPAIR0``    RO/RW  repair state of macro 0, fuse word layout with
                                  the fields of invalid entries zero, writable
                                  while ``WAIT_RELEASE`` is set
   ...      ...            ...    one word per macro, to 0x1DC
   ======== ============== ====== ==================================================

``STATUS``:

.. table::

   ==== ================ ====================================================
   bit  name             meaning
   ==== ================ ====================================================
   0    RUN_BUSY         a software run is active
   1    POST_BUSY        fuse load or POST is running
   2    MEM_READY        the value of ``mem_ready_o``
   3    RUN_FAIL         the last software run had a failing compare
   4    RUN_STOPPED      the last software run stopped on a fail
   5    RUN_ABORTED      the last software run was aborted
   6    POST_FAIL        POST found a failing macro
   7    FUSE_BUSY        the fuse load is running
   8    CAP_VALID        the capture holds a fail
   9    WAIT_RELEASE     fuses loaded, POST disabled, waiting for RELEASE
   ==== ================ ====================================================

``EVENT`` (each bit is set by its event and stays until cleared):

.. table::

   ==== ============ ===========================================================
   bit  name         set when
   ==== ============ ===========================================================
   0    RUN_DONE     a software run ends (completed, stopped or aborted)
   1    RUN_FAIL     a software run ends with a failing compare
   2    POST_DONE    POST ends, or the release is taken with POST disabled
   3    POST_FAIL    POST ends with a failing macro
   4    CMD_REJECT   a command or write was refused (see below)
   5    PROTO_ERR    an engine access was dropped
   6    FUSE_ERR     a fuse word or one of its fields was dropped
   7    TT_FAIL      a transparent check failed
   8    TT_PASS      a transparent pass ended
   9    REPAIR       a remap was applied
   10   ECC          an ECC event triggered a test
   11   FENCE        the block fenced a stream
   12   QSC_TIMEOUT  a quiesce request timed out
   ==== ============ ===========================================================

``irq_o`` is high while ``EVENT & IRQ_EN`` is non-zero.

Refused accesses
~~~~~~~~~~~~~~~~

A refused access changes nothing, answers with ``PSLVERR`` (or the access
error bit on the TAP side) and sets ``EVENT.CMD_REJECT``. The following are
refused:

* an access to an unmapped offset, a write to a read-only register, or a
  write with ``pstrb_i`` other than 4'hF;
* a write to ``CTRL`` with START set while a software run is active, while
  the fuse load or POST is running, with ``MASK`` zero, or with ``ADDR_LO``
  above the effective last row;
* a write to ``PROG0`` to ``PROG15``, ``RUN_CFG``, ``MASK``, ``SKIP``,
  ``ADDR_LO``, ``ADDR_HI`` or the compare mask while a software run is active,
  or a write to ``PROG0`` to ``PROG15`` before the fuse load and POST are done;
* a write to ``MASK`` with more than ``max_active`` (8) bits set;
* a write to ``BUDGET`` of 0 or more than ``max_active``;
* a write to ``TT_LO`` above ``TT_HI``, or to ``TT_HI`` below ``TT_LO`` or not
  below the depth of the history macros;
* a write to ``REPAIR0`` to ``REPAIR23`` while ``WAIT_RELEASE`` is clear,
  while a software run is active or waiting, while a repair is being carried
  out, or with an entry that the fuse load would drop.

ABORT with no software run active and RELEASE while not waiting are ignored
without error. A refused ``CTRL`` write acts on none of its bits.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

When an APB access and a bridge access reach the register file in the same
cycle, the APB access is served first and the bridge access in a later cycle.
Both see the same rules, so a start from either port while a run or POST is
active is refused. Two starts that meet are therefore ordered: the first is
accepted and the second refused.

March programs
--------------

A program is a list of up to 16 elements. A software run takes ``PROG0``
onward up to the first element with LAST set (or all 16), unless
``RUN_CFG.BUILTIN`` selects the constant March C- table. Automatic runs (POST)
always take March C-.

.. table::

   ======= ========= ===================================================
   bits    field     meaning
   ======= ========= ===================================================
   0       DOWN      address order, 0 up (low to high), 1 down
   2:1     NOPS_M1   ops in the element minus one (1 to 4 ops)
   6:3     WRITE     bit ``i``: op ``i`` writes (1) or reads (0)
   10:7    POL       bit ``i``: op ``i`` data polarity
   12:11   BG        background: 0 solid, 1 checkerboard, 2 row stripe,
                     3 column stripe
   13      LAST      last element of the program
   ======= ========= ===================================================

March C- is ``up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)``
with the solid background, elements 0 to 5. It costs ten ops a row.

A run visits rows ``lo`` to ``hi``. For a software run ``lo`` is ``ADDR_LO``
and ``hi`` is the smaller of ``ADDR_HI`` and ``span - 1``, where ``span`` is
the largest depth among the run's macros (logical space) or that depth plus
two (physical space). An automatic run takes ``lo = 0`` and ``hi`` one below
the largest logical depth of its macros. For every element in order, for every
row in the element's order, every op of the element is issued. One op is
issued every cycle with no gap between rows or elements. A collar ignores ops
whose row is not below its depth (logical) or its depth plus two (physical).

Expected data
~~~~~~~~~~~~~

The word written, and the word a read expects, has bit ``j`` equal to
``pol ^ b(bg, r, j)``, where ``r`` is the row and ``b`` is 0 (solid),
``r[0] ^ j[0]`` (checkerboard), ``r[0]`` (row stripe) or ``j[0]`` (column
stripe).

In logical space an op reaches the array as an engine access would, through
the remap and the column shift, over the ``W`` logical bits. In physical space
rows 0 to ``depth - 1`` are the macro's rows and rows ``depth`` and
``depth + 1`` are spare rows 0 and 1, all ``W + 1`` bits wide, with no remap
and no shift.

Fails
~~~~~

A read fails when a compared bit differs from its expected value. In logical
space bit ``j`` of the compare mask covers logical bit ``j``. In physical
space it covers physical bit ``j``. Automatic runs compare every bit, except
the spare-column test of the repair flow.

A fail gives a record of the row, the lowest failing column and a multi-bit
flag. The column is a physical column: in logical space, the lowest failing
logical bit ``j`` is reported as ``j + 1`` when a valid column entry ``c <=
j`` exists, and as ``j`` otherwise.

Fails are ordered by the op's place in the run and then by macro index. A
run counts its fails in that order (``RUN_FAILS``, saturating at 65535).

In run-to-completion mode every op is issued and the capture holds the first
fail. In stop-on-fail mode the run stops issuing at the ``k+1``-th fail, where
``k`` is ``SKIP``. That fail is captured, ``RUN_FAILS`` reads ``k+1`` (65535
when ``k`` is 65535) and ``RUN_STOPPED`` is set. Ops issued after the stopping op may still reach the
macros, so their contents after a stop are unspecified, and the fail counts
and flags of the collars may include compares of those ops. If a stop-on-fail
run has ``k`` or fewer fails it completes, ``RUN_STOPPED`` is clear and the
capture is not valid. Software collects successive fails by rerunning with a
larger ``k``.

The capture holds the macro index, element index, op index, row, expected
word and read word. The words are ``W`` bits wide in logical space and
``W + 1`` bits in physical space, with unused high bits zero. It is cleared at
the start of every software run and never written by an automatic run.

Each collar keeps a sticky fail flag (``MACRO_FAIL``) and a fail count
(``FAIL_CNT``, saturating at 255), both cleared when a run that includes the
macro starts, POST waves included. In run-to-completion mode they count every
failing compare of the macro exactly.

ABORT stops issuing. The run ends with ``RUN_ABORTED`` set and its results
so far.

Software runs
~~~~~~~~~~~~~

A START accepted at a ``CTRL`` write sets ``RUN_BUSY``. The macros of
``MASK`` drop engine accesses from the launch of the run to its end. Between
the accepted write and the launch they keep serving the engine. When the last result is in,
``RUN_BUSY`` falls and ``RUN_DONE`` (and ``RUN_FAIL`` if any compare failed)
is raised in the same cycle. The run is launched within three cycles of the
accepted write, or later while the analyzer is busy with the previous run or
the transparent tester has not yet left one of the run's history macros (it
leaves at the next word boundary and tests none of them until the run ends).
A run of ``n`` ops ends within ``n + 32`` cycles of its launch.

After ``mem_ready_o`` has risen, an accepted START first obtains a quiesce
window (see below) for the streams of the history macros in ``MASK`` and, if
``MASK`` holds a hash-head or Huffman macro, for the tables. Macros of a
stream that is live at the grant are dropped from the run and shown in
``DROPPED``, which every accepted START clears. The run is launched on the
remaining macros with the rules above, counted from the grant instead of the
write. Its row range is still checked against ``MASK`` at the START, and its
rows are those of the remaining macros. An ABORT after the launch ends the
run as usual, and the window goes on with its repairs. If no macro remains, or the request times out, nothing is launched and
the run ends at once with ``RUN_DONE``. ``RUN_FAIL``, ``RUN_STOPPED`` and
``RUN_FAILS`` then read zero, ``RUN_ABORTED`` is set only after a time-out
or an ABORT, and the capture is unchanged. An ABORT before the grant ends
the run in the same way, and the grant that follows is released unused (no
request is raised when none was yet). An ABORT in the cycle the acknowledge
is first seen is taken either way.

Quiesce handshake
-----------------

After ``mem_ready_o`` has risen, every March run, spare test and remap takes
place inside a quiesce window that the job scheduler grants. Before it, no job
runs and every macro is free for test.

The handshake is four-phase. The block raises ``qsc_req_o`` with
``qsc_streams_o`` and ``qsc_tables_o`` stable. The job scheduler raises
``qsc_ack_i`` at a job boundary and from then on issues no access to the
requested resources. ``stream_live_i`` is sampled in the cycle the
acknowledge is first seen high. The window holds the history macros of the
requested streams that are not live and, when ``qsc_tables_o`` is set, the
eight hash-head and Huffman macros. The block tests only the macros of the
window, then drops the request, and the job scheduler drops the
acknowledge. A new request is raised only after the acknowledge has been
seen low.

A request is never withdrawn before its acknowledge. With the request first
high in cycle ``r``, an acknowledge first seen high by cycle
``r + QSC_TIMEOUT`` is a grant. Otherwise the time-out expires at the end of
that cycle. The ``QSC_TIMEOUT`` event is then set, the request and its
resource fields are held until the acknowledge rises, the grant is released
unused (the request falls without any test), and the block waits for the
acknowledge to fall. An acknowledge can therefore never be taken as the grant
of a later request.
``QSC_TIMEOUT`` of zero disables the time-out.

An ``rst_ni`` reset can withdraw a request whose acknowledge is on its way.
After reset the block therefore raises its first request only when the
acknowledge has been low for ``QSC_TIMEOUT`` cycles in a row (at least one),
so an acknowledge that rises before any request of its own is waited out.

One window is open at a time. When the handshake is free the next request is
chosen in this order:

#. a software run waiting for its window;
#. a slice or an ECC-triggered table test that is due, while ``CTRL.LOCK`` is
   clear;
#. a pending repair, taking the groups in rotation from the one after the
   last served.

A group is either the tables or the two history macros of one stream. A
software run requests all its groups together. Within a window the block
first makes the run that the window was requested for, a software run, or
March C- over the window's macros for a slice or table test. It then carries
out every pending repair of a window macro, as the repair section
describes, and drops the request. A macro of the window is held from the
transparent tester from the cycle after the acknowledge is first seen high to
the drop. The tester's stop is requested in that cycle, and no word starts on
the macro after it.

The sources are sampled in the cycle the handshake becomes free, so a START
written in that cycle waits for the next window. A slice of the tables also
serves the table triggers of the macros it tests. ``CTRL.LOCK`` defers only
requests not yet raised. When ``QSC_TIMEOUT`` cycles pass while the block
waits for the acknowledge to fall (counted from the fall of the request, or
from reset), the ``QSC_TIMEOUT`` event is set once,
a waiting software run ends as after a time-out, and the block goes on
waiting. The contents of every window macro are unspecified after the
window, so the job scheduler grants the tables only at a boundary where no
continued job needs them. ``stream_live_i`` and ``qsc_ack_i`` may be in any
state after reset, because the job scheduler need not share ``rst_ni``.

Transparent testing
-------------------

The transparent tester tests the history macros while the engine runs. One
word of one macro is under test at any time in the whole block. For that
word the tester reads the stored data ``D`` into a holding register, writes
``~D``, reads the word back and checks it against ``~D``, and writes ``D``
back. The four ops are R1, W1, R2 and W2. Each op is offered to the macro
port it needs (reads to the read port, writes to the write port) and is
accepted in the first cycle in which the engine leaves that port idle. The
engine keeps priority and never stalls. Transparent ops pass the remap and
the column shift as engine accesses do, over the ``W`` logical bits.

W1 is offered in the cycle after R1's data is captured, that is two cycles
after R1 is accepted. R2 is offered in the cycle after W1 is accepted, W2 in
the cycle after R2 is accepted, and the next word's R1 in the cycle after W2
is accepted.

Hold window
~~~~~~~~~~~

From the cycle in which W1 is accepted up to and including the cycle in
which W2 is accepted, an engine read of the word under test returns ``D``
from the holding register. Whether a read hits is decided in the cycle it is
issued and travels with the read, so the data returned is the value that
was valid at issue. Outside the window an engine read returns the macro's
data as usual.

Aborts and stops
~~~~~~~~~~~~~~~~

An engine write to the word under test in any cycle from R1's acceptance up
to and including W2's acceptance aborts the word. No tester op of that word
is accepted in a later cycle, the holding register is invalidated, the
engine's data stays in the macro and the word is retried from R1. After four
aborts in a row the word is skipped and counted. A W2 cannot be accepted in
the cycle of an engine write, because the engine holds the write port.

An engine write to the word is seen through a register. An op accepted in
the cycle of the write stands, but the word is aborted, no op of it is
accepted from the next cycle on, and the retry's R1 is offered two cycles
after the write. Invalidating the holding register clears its valid bit
only, so a read that hit in the cycle of the write still returns ``D``. The
abort takes effect in the cycle after the write. From that cycle on an
engine read of the word returns the macro's data (the engine's write) until
the retry's W1 is accepted. The
data of an R1 or R2 of an aborted or dropped word are discarded. The abort
count rises once per try and is cleared when the word is tested, skipped or
dropped.

Every other reason to stop (sweep disabled, a March run waiting for the
macro, a quiesce window, a remap change, a fence of the macro, a move to
another macro) takes effect only at a word boundary. If W1 has not been accepted when the stop is requested, the
word is dropped at once (the macro still holds ``D``). Otherwise the word
runs on to W2's acceptance with the hold window intact, and the collar
leaves transparent mode in the next cycle. The macro therefore never holds
``~D`` of a word that the tester has left. A stop request is registered
like an abort, and an op accepted in the cycle in which the stop is
requested stands, so a W1 accepted in that cycle makes the word run on. An
abort of a word that is running on ends it without a retry, and the collar
leaves transparent mode in the cycle after the abort takes effect. A remap
is applied, and a March run starts on a history macro, only after its collar
has left transparent mode. A word ends (tested, skipped or dropped) within
16 cycles in which the port of its offered op is idle. Every bound of the
tester counts such cycles: an engine that keeps a port busy holds the word,
and with it the stop, as long as it does so.

A fence of the macro requests the stop in every cycle in which ``FENCE``
holds the macro's stream, from the cycle in which it rises (two cycles after
an unrepairable result, or the cycle after a ``FENCE_SET`` write acts).
While the word engine holds a word, the collar stays in transparent mode
whatever ``FENCE`` reads. From the cycle after the word ends, the collar
follows ``FENCE``, so a fence lifted before W2 is accepted leaves the macro
unfenced and the tester goes on with the next word.

An ``rst_ni`` reset returns the word engine to idle and clears the holding
register. A word caught between W1 and W2 keeps ``~D`` in the macro. This is
allowed because the macro contents are scratch across that reset (see the
reset section).

Sweep
~~~~~

With ``TT_CTRL.SWEEP`` set and ``mem_ready_o`` high, the tester sweeps the
history macros in index order, from macro 0 after reset, each from ``TT_LO`` to ``TT_HI``, and wraps
from the last to the first. A macro in a March run or fenced is passed over.
A TARGET_GO write makes the tester move to ``TT_CTRL.TARGET`` at the next
word boundary and run one pass over it, after which the sweep goes on with
the macro after the target. TARGET_GO is ignored while SWEEP is clear, before
``mem_ready_o`` and when TARGET is 16 or above. A later TARGET_GO replaces
one that has not yet reached its word boundary. A target in a March run or
fenced is passed over like any blocked macro. A pass cut short by a stop, a
block or a TARGET_GO is not counted, and the next pass over that macro starts
again at ``TT_LO``. A pass ends when every word of the range has been tested or
skipped. Its macro's pass count is then incremented.

A check fail (any logical bit of R2 differing from ``~D``) gives a fail
record (row, lowest failing physical column, multi-bit flag) on the
analyzer's transparent lane, increments the macro's transparent fail count
and raises the ``TT_FAIL`` event. The word is still restored from the
holding register.

With half of the slots of each port idle at random, a pass over one history
macro (2048 words) ends within 32,768 cycles.

.. table::

   ======== ============== ====== =================================================
   offset   name           access content
   ======== ============== ====== =================================================
   0x300    ``TT_CTRL``    RW/W1  [0] SWEEP (RW), [8:4] TARGET (RW), [12] TARGET_GO
                                  (W1)
   0x304    ``TT_LO``      RW     [10:0] first word of a pass, reset 0
   0x308    ``TT_HI``      RW     [10:0] last word of a pass, reset 2047
   0x30C    ``TT_STATUS``  RO     [0] active, [8:4] macro under test, [26:16] word
                                  under test
   0x340    ``TT_COUNT0``  RO     history macro 0: [15:0] passes, [23:16] skipped
                                  words, [31:24] fails, each saturating
   ...      ...            ...    one word per history macro, to 0x37C
   ======== ============== ====== =================================================

A write to ``TT_LO`` or ``TT_HI`` takes effect at the start of the next
pass. ``TT_STATUS.active`` rises in the cycle after ``TT_CTRL.SWEEP`` reads
set with ``mem_ready_o`` high, and falls once the tester has left its word
after SWEEP is cleared. Between two passes the tester moves through the
macros one a cycle until it finds one that is not blocked, and meanwhile
``TT_STATUS`` gives the macro it is at and ``TT_LO`` as the word, from the
cycle after a ``TT_LO`` write on. When every history macro is blocked it
keeps moving through them.

Redundancy analysis
-------------------

Every run to completion in logical space, POST waves included, feeds the
analyzer. The macros of a run are bound to analyzer lanes in index order (the
lowest macro of the mask to lane 0), so a run holds at most ``max_active``
(8) macros. Stop-on-fail runs and physical-space runs are not analyzed and leave the
macro's result unchanged. An aborted run leaves the result of its macros at
"not analyzed".

A lane keeps the fails of its macro while the run goes on. A record equal to
a stored entry (same row and column) is merged into it, and a multi-bit flag
is kept if either had it. A row is must-repair when it has a multi-bit fail
or fails in two distinct columns. A column is must-repair when it has fails
in three distinct rows. A fail in a must-repair row is absorbed, and so is a
single-bit fail in a must-repair column. A multi-bit fail in a must-repair
column makes its row must-repair, because the word has a second bad cell.
Stored entries of a line that becomes must-repair are released. At most
eight other entries are stored. A ninth distinct entry overflows the store
and the macro is unrepairable, because a repair is never proposed from an
incomplete fail map. More must-repair rows than two or more must-repair
columns than one also make the macro unrepairable and set the overflow
flag.

When the run ends, each lane's macro is allocated spares. A fail record
``(r, c)`` names a failing cell. It is a cell of spare row ``k`` when row
``r`` was served by spare row ``k`` during the run, and a cell of the macro
otherwise. A multi-bit record stands for at least two failing cells of that
word. The repair state holds up to two row entries and one column entry, and
the physical column that carries no data (the unused column ``U``) is the
column entry when it is valid and column ``W`` otherwise. A repair state
covers the fails when every failing macro cell ``(r, c)`` has row ``r``
served by a spare row or ``c = U``, every spare row that serves a row has
all its known bad cells (the fails just seen in it and its recorded defects)
in column ``U``, and every recorded bad cell of the spare column lies in a
row served by a spare row or ``U = W``. Existing entries stay where they are
unless their spare row cannot be used any more, in which case the entry may
move to the other spare row. A new or moved entry costs one spare, and so
does a new column entry.

The allocator tries the existing column state first (a new column entry
only when none is valid), then each column with a residual fail
(must-repair columns included) in ascending order as a new column entry, and
then, also in ascending order, the bad column of each spare row that is bad
in exactly one column (its recorded defects and the fails just seen in it),
because that column as the column entry makes the spare row usable. For each
it covers what is left by rows. New row entries take the free spare rows in
index order, the lower row first. The allocator keeps the solution with the
fewest new spares, the earlier one on a tie. The verdict is clean (no fail), repairable (the proposed state covers
every fail) or unrepairable (no state covers them, or the store overflowed).
The analyzer never proposes a state that leaves a recorded fail uncovered.
The proposal is the whole repair state in the fuse word layout, with the
fields of invalid entries zero. For a clean or unrepairable macro it equals
the current repair state.

The analyzer also has a transparent lane. At the start of each transparent
pass it is bound to the pass's history macro, and it takes the fail records
of the pass's checks in the order of the words, with the same rules as a run
lane. When a pass with at least one fail ends (every word of the range tested
or skipped), the macro is allocated as the macros of a run are, with the
repair state and defects it has at that time, and its ``ANA`` and
``PROPOSAL`` words are written within 64 cycles of the ``TT_PASS`` event. A
clean pass, and a pass cut short, leave them unchanged. When a run's
allocation and a pass's allocation are due together, the order is free, and
a run waiting for its launch waits for both.

Spare defects are recorded per macro: for each spare row the set of its bad
columns (one column, or more than one), and for the spare column its bad
rows (up to two, or more than two). They are empty after reset. The fails
seen in spare rows by an analyzed run and the bad cells found by spare tests
add to them.

.. table::

   ======== =============== ====== =====================================================
   offset   name            access content
   ======== =============== ====== =====================================================
   0x200    ``ANA0``        RO     result of macro 0: [1:0] verdict (0 not analyzed,
                                   1 clean, 2 repairable, 3 unrepairable), [2] overflow,
                                   [4:3] new spares proposed
   ...      ...             ...    one word per macro, to 0x25C
   0x280    ``PROPOSAL0``   RO     repair state proposed for macro 0, fuse word layout
   ...      ...             ...    one word per macro, to 0x2DC
   ======== =============== ====== =====================================================

A macro's ``ANA`` word is cleared when an analyzed run that includes it is
launched and is written when its allocation ends, at most 64 cycles after
``RUN_DONE``. The allocation of a run always ends, and its words are written,
before the next run is launched. An ABORT that arrives before the launch
takes effect just after it, so the run still clears the words of its
macros. A new run (a POST wave included) starts only when the analyzer
is idle, and a START accepted while it is busy waits for it.

A lane bound to a macro that has a pending repair, other than the one being
carried out, starts with the rows and the column of that repair that differ
from the repair state loaded as must-repair lines. A fail on them is
therefore absorbed, and the proposal keeps them. This applies to run lanes
and to the transparent lane alike. A lane is seeded when at least one line
was loaded. Such a seeded lane that sees no fail gives a clean verdict. A seeded lane that ends unrepairable writes its ``ANA`` word
as usual, but it is no unrepairable result for the fault response, because
the seeded lines may be what leaves no solution. The pending repair is kept,
and its repair starts with a re-analysis.

The allocator runs again after a spare test on a fail map rebuilt by an
analyzed run in the same window (see the repair section), so no fail map is
kept across runs, and a lane bound to other macros since cannot hide the
fails of a macro under repair.

Repair flow, slicing and fault response
---------------------------------------

Repair
~~~~~~

Each macro has a repair state (``REPAIR``), origin bits (``ORIGIN``), at most
one pending repair and its spare defect record. An ``ANA`` word written with
a repairable verdict makes its proposal the macro's pending repair, in place
of any earlier one, and sets ``ORIGIN.PENDING``. A clean verdict leaves a
pending repair in place, and an unrepairable verdict drops it.

A pending repair is carried out inside a window that holds its macro, or,
before ``mem_ready_o`` has risen, after the last POST wave or while no
software run is active or waiting. A repair starts only when the collar of
its macro is not in transparent mode and the analyzer is idle, so the
allocation of a pass that ended after the grant comes first. Repairs are
carried out one macro at a time, the lowest index first among the macros
ready to start, in these steps. Each run of a step is an automatic run of
March C- on the macro alone, launched within 8 cycles of the end of the
previous run (the end of its analysis for an analyzed run). A repair
therefore takes at most six runs: two spare tests, two re-analyses, and two
retests when the second round needs no new spare test (each spare is tested
once after reset).

#. Spare test. A spare is used by the pending repair when its entry is valid
   there and differs from the repair state. Every used spare that has not
   been tested since reset is tested in physical space. The spare rows are
   tested together by one run over rows ``depth`` and ``depth + 1`` with
   every bit compared, which counts as the test of both. The spare column is tested by one run over rows 0 to
   ``depth + 1`` that compares physical bit ``W`` alone. A fail at row
   ``depth + k`` and column ``c`` adds ``c`` to the bad columns of spare row
   ``k``, and a fail of the column run at row ``r`` below ``depth`` adds
   ``r`` to the bad rows of the spare column. The runs are not analyzed.
#. Re-analysis. When the spare test found a bad cell that the defect record
   did not hold, the macro is rerun in logical space over its whole depth as
   an analyzed run, with the repair state unchanged. A repairable verdict
   gives a new pending repair and the steps start again at the spare test. A
   clean verdict drops the pending repair and ends the repair. An
   unrepairable verdict makes the macro unrepairable, and so does a new bad
   cell found after two re-analyses of one repair (the re-analysis that a
   repair from a seeded lane starts with counts as one).
#. Apply. The pending repair becomes the repair state in one cycle and the
   ``REPAIR`` event is raised. An entry that changed takes the field origin,
   and an unchanged one keeps its origin.
#. Retest. The macro is rerun in logical space over its whole depth as an
   analyzed run. A clean verdict ends the repair and clears
   ``ORIGIN.UNREPAIRABLE``. A repairable verdict of the retest after the
   first apply starts one more round from the spare test with its proposal.
   Any other verdict makes the macro unrepairable.

A macro made unrepairable keeps the repair state as it stands, loses its
pending repair and is fenced as the fault response describes.
``ORIGIN.UNREPAIRABLE`` is set by every unrepairable result of the macro,
from the analyzer or from the repair flow (the verdict of a seeded lane is
none), and is cleared when a repair of the macro passes its retest. While a macro's repair is being carried out,
only the verdicts of its own runs count for it, and they change its pending
repair and ``ORIGIN.PENDING`` only as the steps above give. The runs of a repair are automatic runs. They update
``MACRO_FAIL``, ``FAIL_CNT``, ``ANA`` and ``PROPOSAL`` like any run, and never
touch the capture or the software run status.

A pending repair whose stream is live at the grant stays pending, and its
group is requested again when the handshake is next free and nothing of
higher priority is due. While a repair is pending, ECC-triggered tests of its
macro are held.

With ``post_en_i`` low, software can restore saved repairs by writing
``REPAIR0`` to ``REPAIR23`` while ``WAIT_RELEASE`` is set, no software run is
active or waiting and no repair is being carried out. The written entries
become the repair state at once, an entry that differs from the current one
taking the field origin, and the macro's pending repair is dropped. Pending
repairs found by software runs in that state are carried out before the
release takes effect. A RELEASE written while a software run is active or
waiting, while the analyzer is busy or while a repair is pending or being
carried out is taken when all of them have ended. A START accepted while a
repair is being carried out is launched after it ends, within the bound
counted from that end.

Slicing
~~~~~~~

When ``SLICE_PERIOD`` is not zero, a timer that runs while ``mem_ready_o``
is high makes a slice due every ``SLICE_PERIOD`` cycles, counted from the
rise of ``mem_ready_o`` or from the last write of ``SLICE_PERIOD``. A due
slice is kept until its window is requested, and an expiry while one is due
is not counted again. A write of ``SLICE_PERIOD``, zero included, restarts
the timer and leaves a due slice due. A due test of the tables goes before a
due slice of a stream, and when the due slice is the tables' one window
serves both. Slices take the groups in rotation: the tables, then
streams 0 to 7, then the tables again. The rotation moves on when the
slice's request is granted or times out, whether or not the stream was
live. A slice runs March C- on the window's macros as one analyzed run.

ECC-triggered tests
~~~~~~~~~~~~~~~~~~~

``ECC_CNT`` counts the ``ecc_ce_i`` events of each macro, saturating at 255.
When ``ECC_THRESH`` is not zero and an event leaves the count at or above
``ECC_THRESH``, the count clears, the macro's trigger is set and the ``ECC``
event is raised. An ``ecc_ue_i`` event sets the trigger at once and raises
the event, with the count unchanged. Events are counted in every state,
before ``mem_ready_o`` included.

The trigger of a history macro is served by a transparent pass. While
``TT_CTRL.SWEEP`` is set, ``mem_ready_o`` is high, no TARGET_GO is waiting
and the tester is not on a triggered macro, the block makes a TARGET_GO of
its own for the next triggered history macro, in rotation from the one
after the last served. A TARGET_GO written by software in the same cycle
goes first. A trigger clears when a pass over its macro ends, so a target
replaced by software, passed over or cut short is asked for again. The trigger of a hash-head or Huffman macro makes a
test of the tables due, carried out as a slice of the tables without moving
the rotation, and the triggers of the macros it tested clear when its run
ends (a trigger set after the launch of that run stays). A trigger is held
while ``CTRL.LOCK`` is set and while its macro has a pending repair. Slices are likewise deferred while ``CTRL.LOCK`` is set.

Fault response
~~~~~~~~~~~~~~

An unrepairable result is one of the following:

- an ``ANA`` word written with the unrepairable verdict by a lane that was not
  seeded, for a macro whose repair is not being carried out;
- the end of a repair that makes its macro unrepairable.

The ``ANA`` word of a run that a repair launched is no result by itself,
because the repair decides for its macro. A repair that ends unrepairable on
the verdict of its re-analysis or retest gives one result, in the cycle in
which that ``ANA`` word is written. A repair that ends unrepairable on a new
bad cell after two re-analyses gives its result within four cycles of the end
of its last spare test. Every result counts, whatever the macro's verdict was
before, so a fence cleared by software comes back with the next unrepairable
result of a run, a pass or a repair. Each result fences its streams, raises
``mce_o`` and sets ``EVENT.FENCE`` once. The results of one cycle are taken
in one update, with one raise of ``mce_o``, one ``EVENT.FENCE`` and one
``job_retry_o`` pulse for each newly fenced stream. ``ORIGIN.UNREPAIRABLE``
is set one cycle after the result.

An unrepairable history macro fences its stream. An unrepairable hash-head
or Huffman macro fences all eight streams. A fenced collar drops engine
accesses, reads zero and flags them. March runs still test it, and the
transparent tester passes over it. A fence raises ``mce_o``, which stays
high until software clears it, sets ``EVENT.FENCE`` and pulses
``job_retry_o`` for each newly fenced stream, so that the job scheduler
retries the in-flight job. A new unrepairable result on a stream that is
already fenced raises ``mce_o`` and the event again without a pulse.
``job_retry_o`` pulses only after ``mem_ready_o`` has risen, because no job
runs before it, and it pulses also for a stream fenced inside a window,
where the job scheduler has no job in flight to retry.

The block sets ``FENCE``, ``mce_o`` and ``job_retry_o`` at the end of the
cycle after the result, so they show it two cycles after the result whatever
software cleared in between, and ``EVENT.FENCE`` one cycle later. A
``FENCE_CLR`` or ``MCE`` write that acts at the end of that same cycle loses
to the set (the register map gives the cycle in which a write acts). Such a
``FENCE_CLR`` gives no ``job_retry_o`` pulse for a stream that was fenced
already, and it leaves the table fence of a table result in place. A clear
that acts later stays in effect until the block sets that stream or
``mce_o`` again for a later result. Where the cycle of a result is only
bounded, a clear that acts inside the bound may or may not lose to it. A
stream cleared by software and fenced again by the block counts as newly
fenced.

A history macro under transparent test is fenced only when the tester has
left it at the end of its word, which the fence makes the tester reach.
``FENCE``, ``mce_o`` and the pulse do not wait for it. An unrepairable table
macro also fences every hash-head and Huffman collar, and ``FENCE`` then
reads 8'hFF. A ``FENCE_CLR`` write that clears any stream lifts the table
fence. Fences and ``mce_o`` are lost with ``rst_ni``. With ``post_en_i``
low, software can restore saved fences through ``FENCE_SET`` before it
writes RELEASE.

.. table::

   ======== ================= ====== =================================================
   offset   name              access content
   ======== ================= ====== =================================================
   0x380    ``FENCE``         RO     [7:0] fenced streams
   0x384    ``FENCE_SET``     W1     [7:0] fence streams (no ``job_retry_o``,
                                     ``mce_o``, ``EVENT.FENCE`` or table fence)
   0x388    ``FENCE_CLR``     W1     [7:0] unfence streams
   0x38C    ``MCE``           W1C    [0] machine-check error
   0x3A0    ``QSC_TIMEOUT``   RW     [15:0] cycles before a request is given up,
                                     reset 1024
   0x3A4    ``SLICE_PERIOD``  RW     [23:0] cycles between slices, 0 disables, reset 0
   0x3A8    ``ECC_THRESH``    RW     [7:0] correctable events that trigger a test,
                                     0 disables, reset 16
   0x3AC    ``DROPPED``       RO     [23:0] macros dropped from the last software run
                                     because their stream was live
   0x400    ``ECC_CNT0``      RO     [7:0] correctable events of macro 0
   ...      ...               ...    one word per macro, to 0x45C
   0x480    ``ORIGIN0``       RO     macro 0: [0] ROW0, [1] ROW1, [2] COL from a field
                                     repair (0: fuse), [4] PENDING, [5]
                                     UNREPAIRABLE
   ...      ...               ...    one word per macro, to 0x4DC
   ======== ================= ====== =================================================

``IRQ_EN`` has a read/write enable for every ``EVENT`` bit. A write of
``QSC_TIMEOUT``, ``SLICE_PERIOD`` or ``ECC_THRESH`` takes effect from the
next cycle. ``DROPPED`` is cleared by every accepted START.

Fuse load
---------

After ``rst_ni`` is released the block reads one fuse word per macro, macro 0
first, with one request outstanding. Each word is:

.. table::

   ======= ============ ==============================================
   bits    field        meaning
   ======= ============ ==============================================
   31      ROW0_VALID   remap entry 0 valid
   30:20   ROW0         logical row served by spare row 0
   19      ROW1_VALID   remap entry 1 valid
   18:8    ROW1         logical row served by spare row 1
   7       COL_VALID    column entry valid
   6:0     COL          physical column replaced by the shift
   ======= ============ ==============================================

Rows are right-aligned for the smaller macros. An entry is dropped, and the
macro's ``FUSE_ERR`` bit and the ``FUSE_ERR`` event are set, when its row is
not below the logical depth, when its column is above ``W``, or when ROW1
equals ROW0 with both valid (entry 1 is dropped). A fuse word acknowledged
with ``fuse_err_i`` is dropped whole. The fuse box must acknowledge every
request. The accepted entries are the macro's repair state, shown in
``REPAIR0`` to ``REPAIR23`` in the same layout.

POST
----

With ``post_en_i`` high, POST starts when the fuse load ends. It runs March C-
in waves. The macros are taken in order of depth class, deepest first
(history, hash head, Huffman), and by index within a class. Each wave takes the
next ``BUDGET`` macros of that order, so a wave's last slots are filled from
the next class. ``BUDGET`` is read when a wave starts. Each wave is an
automatic run over its macros. When the last wave has ended and its
analysis and the fences that follow it are done, ``POST_DONE`` (and
``POST_FAIL`` if any macro failed) is raised and ``mem_ready_o`` rises.

``BUDGET`` is loaded from ``post_budget_i`` in the first cycle after reset
release, before the first wave, so that the chip can set the POST budget
without software. It can be changed afterwards.

A fault-free POST at a budget of 8 ends within 56,000 cycles of reset
release. A repair adds its runs to that time.

When the last wave's analysis is done, POST carries out the pending repairs
of every macro, as the repair section describes, before ``POST_DONE`` and
``mem_ready_o``. ``POST_FAIL`` reports a failing wave even when the macro was
repaired. A macro made unrepairable is fenced before ``mem_ready_o`` rises.

With ``post_en_i`` low, the block loads the fuses, sets ``WAIT_RELEASE`` and
waits. Software can run tests and restore repairs and fences in that state.
Writing RELEASE raises ``mem_ready_o`` and ``POST_DONE``.

TAP
---

The TAP is an IEEE 1149.1 controller with a 4-bit instruction register.

.. table::

   ========= ======= =========================================
   code      name    data register
   ========= ======= =========================================
   4'b0001   IDCODE  32-bit identification, reset instruction
   4'b0100   IJTAG   the SIB network
   4'b1111   BYPASS  1 bit
   others    BYPASS  1 bit
   ========= ======= =========================================

Capture-IR loads 4'b0101. The IDCODE is ``32'h1CB0_0001`` in the default
configuration. Test-Logic-Reset, entered by ``trst_ni`` or by five TCK cycles
with TMS high, selects IDCODE and closes the SIBs. The eight controllers of a
chip chain TDI to TDO.

SIB network
~~~~~~~~~~~

Under IJTAG the data register is a chain of three SIBs, each with its segment.
A SIB is one bit. Update-DR sets it to the value shifted in, and an open SIB
inserts its segment into the chain. Capture-DR loads each SIB bit with its
state. The chain, from the bit next to TDO, is:

.. table::

   ========== ================ =======================================
   position   element          length
   ========== ================ =======================================
   1          SIB status       1
   2          status segment   16, when SIB status is open
   3          SIB access       1
   4          access segment   44, when SIB access is open
   5          SIB diag         1
   6          diag segment     186, when SIB diag is open
   ========== ================ =======================================

Bit 0 of a segment is the one nearer TDO. A scan of ``L`` bits shifts in
``b[0]`` first and ends with ``b[p]`` at chain position ``p`` counted from 0
next to TDO, so a scan value taken as an integer, LSB first, maps bit ``p`` to
position ``p``. Segments ignore Update-DR except as stated.

Status segment (captured at Capture-DR):

.. table::

   ===== ============== ==========================================================
   bit   name           meaning
   ===== ============== ==========================================================
   0     BUSY           a bridge access is in flight, or TARGET_READY is set
                        and the bridge's link is not yet back (TCK side)
   1     TARGET_READY   the engine domain is out of reset (synchronized)
   2     ACC_ERR        the last access was refused, aborted or answered with
                        an error
   3     RUN_BUSY       snapshot of ``STATUS.RUN_BUSY``
   4     RUN_DONE       snapshot of ``EVENT.RUN_DONE``
   5     RUN_FAIL       snapshot of ``STATUS.RUN_FAIL``
   6     POST_BUSY      snapshot of ``STATUS.POST_BUSY``
   7     MEM_READY      snapshot of ``STATUS.MEM_READY``
   8     POST_FAIL      snapshot of ``STATUS.POST_FAIL``
   9     CAP_VALID      snapshot of ``STATUS.CAP_VALID``
   10    RUN_STOPPED    snapshot of ``STATUS.RUN_STOPPED``
   11    DIAG_PENDING   a diagnostic snapshot was requested and has not arrived
   12    SNAP_VALID     a status snapshot has arrived since the last TAP reset
   15:13 reserved       zero
   ===== ============== ==========================================================

Bits 3 to 10 come from one snapshot taken in a single ``clk_i`` cycle, so
RUN_DONE and RUN_FAIL of a run are always seen together. Snapshots are
refreshed continuously through a request and acknowledge handshake. A
snapshot is at most ten TCK cycles plus six ``clk_i`` cycles old.

Access segment:

.. table::

   ====== ======= ============================== ==============================
   bits   field   shifted in (used at Update-DR) captured at Capture-DR
   ====== ======= ============================== ==============================
   0      GO      1 launches an access           BUSY
   1      WRITE   1 write, 0 read                ACC_ERR
   11:2   ADDR    word address (byte address     address of the last launched
                  bits 11:2)                     access
   43:12  DATA    write data                     read data of the last
                                                 completed read
   ====== ======= ============================== ==============================

An Update-DR with GO set launches the access if BUSY is clear and
TARGET_READY is set. Otherwise nothing is launched and ACC_ERR is set. A
launch clears ACC_ERR and sets BUSY. The access is carried out by the
register file with the same rules as an APB access. BUSY clears when the
handshake has completed (the acknowledge has risen and fallen again). ACC_ERR
is then the access's refusal flag. Polling is done by rescanning with GO
clear until BUSY reads zero.

Diagnostic segment: an Update-DR while SIB diag is open requests a snapshot
of the run results and sets DIAG_PENDING, which clears when the snapshot has
arrived. The Update-DR that opens SIB diag requests none. Capture-DR loads the last snapshot: bits 15:0 are ``RUN_FAILS``,
bits 88:16 the read word, bits 161:89 the expected word, 173:162 the row,
175:174 the op, 179:176 the element, 184:180 the macro and bit 185 the valid
flag of the capture.

Bridge
~~~~~~

The bridge is a four-phase request and acknowledge between TCK and
``clk_i``. The TCK half holds the request fields from Update-DR until the
handshake completes, and the engine half holds the response until the request
falls. The engine half acts on a rising edge of the request only, and after
its own reset it ignores a request that is already high until it has seen it
low. TRST clears the request and BUSY but never the request fields, so a
request caught by TRST is carried out as issued or not at all. Target-ready is
a flag set by the engine domain after its reset and cleared by ``rst_ni``. It
crosses through two TCK flops that ``rst_ni`` does not reset, and only that
synchronized value gates a launch, BUSY and the abort. When it falls while an
access is in flight, the access is aborted: BUSY clears, ACC_ERR is set and
the request falls.

After a TAP reset, and whenever target-ready rises again, the two halves
exchange a link flag before the first launch. The TCK half raises it once it
has seen the engine half's echo of the old flag fall, and the link is back
when the echo of the new flag arrives, a few cycles of each clock later.
From the rise of target-ready until then BUSY reads one, and a launch is
refused with ACC_ERR set, so a host that polls BUSY before each launch never
meets the refusal.

The status and diagnostic snapshots keep the same rules. After ``rst_ni`` the
engine half loads a snapshot only for a request that it has seen low since its
reset, and while target-ready is low the TCK half drops a pending snapshot
request. A dropped diagnostic request stays pending, with DIAG_PENDING set,
and is raised again once the link is back. The held word therefore never
changes while the TCK half copies it, whatever the length and place of an
``rst_ni`` pulse, and bits 3 to 10 of the status segment keep the last copy
until the first snapshot after the reset arrives.

Reading one fail over the TAP takes one IR scan (IJTAG), one DR scan to open
SIB diag, one to request the snapshot and one to shift it out, with at least
one TCK cycle in Run-Test/Idle between the last two, at TCK up to 50 MHz.
A capture taken before the requested snapshot has arrived (with no
Run-Test/Idle cycle, or with a slower ``clk_i``) shifts out the previous
snapshot with DIAG_PENDING set.
