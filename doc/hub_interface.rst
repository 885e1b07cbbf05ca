Test-access and repair-data hub: interface
==========================================

``cmb_hub_top`` is placed once in each chiplet. It is the chiplet's node in
the package's JTAG tree, linking the TAPs of the engines' memory BIST and
logic BIST controllers and the host TAPs of the child hubs into the scan
path, and it keeps the chiplet's repair data: it reads the fuse array at
power-on, holds every engine macro's repair word in a repair store, answers
the engines' fuse ports from the store, collects the repairs that the engines
make in the field and appends them to the fuse array on command.

The hub runs on the engine clock ``clk_i`` (480 MHz) with ``rst_ni`` and on
``tck_i`` (up to 50 MHz) with ``trst_ni``. Every engine shares ``clk_i``.

Configuration
-------------

The top takes one parameter, ``CFG`` of type ``cmb_hub_pkg::cmb_hub_cfg_t``.

.. table::

   ============== ============= ============= =================================================
   field          default       small         meaning
   ============== ============= ============= =================================================
   ``neng``       8             2             engines, 1 to 8
   ``nchild``     3             1             child hubs, 0 to 4
   ``fuse_words`` 256           16            32-bit fuse words, a power of two, 16 to 256
   ``idcode``     32'h1CB2_0001 32'h1CB2_0001 IDCODE of the hub's own TAP
   ============== ============= ============= =================================================

Every engine has 24 macros. The derived sizes are ``NPORT = 2*neng + nchild``
link ports, ``NWORD = 24*neng`` store words and ``FUSE_ADDR_W =
log2(fuse_words)`` fuse address bits.

Ports
-----

Clocks and resets
~~~~~~~~~~~~~~~~~

.. table::

   ================= === ======== ==================================================
   port              dir width    description
   ================= === ======== ==================================================
   ``clk_i``         in  1        engine clock
   ``rst_ni``        in  1        repair side reset, asynchronous assertion,
                                  release synchronous to ``clk_i``
   ``tck_i``         in  1        test clock
   ``trst_ni``       in  1        test reset, asynchronous
   ``eng_rst_ni``    in  neng     each engine's ``rst_ni``, driven from a flop on
                                  ``clk_i`` by the chiplet's reset controller
   ================= === ======== ==================================================

``eng_rst_ni`` is sampled as an ordinary ``clk_i`` input, so the chiplet's
reset controller must assert and release it synchronously to ``clk_i``. It
also gates the fuse ports' acknowledge, data and error without a flop, so
that no answer reaches an engine in a cycle of its reset. It must therefore
arrive within 35% of the clock period, which a flop of the reset controller
next to the hub gives.

Host TAP and link ports
~~~~~~~~~~~~~~~~~~~~~~~

.. table::

   ================== === ======== ==================================================
   port               dir width    description
   ================== === ======== ==================================================
   ``tms_i``          in  1        sampled on rising TCK
   ``tdi_i``          in  1        sampled on rising TCK
   ``tdo_o``          out 1        end of the scan path
   ``tdo_oe_o``       out 1        high while the host TAP is in Shift-IR or Shift-DR
   ``port_tms_o``     out NPORT    TMS of each port, low while the port is parked
   ``port_tdi_o``     out NPORT    TDI of each port
   ``port_tdo_i``     in  NPORT    TDO of each port
   ``port_trst_no``   out NPORT    TRST of each port, active low
   ``port_ready_i``   in  NPORT    power good of the TAP behind each port,
                                   asynchronous
   ================== === ======== ==================================================

Port ``e`` is the memory BIST TAP of engine ``e``, port ``neng + e`` the logic
BIST TAP of engine ``e`` and port ``2*neng + c`` the host TAP of child hub
``c``. TCK is distributed to every TAP by the integrator.

The scan path has no flop in the hub. TMS reaches the ports through one gate,
and TDO passes the bypass multiplexers to the next port and to ``tdo_o``.
Every hub is timed to the figures below, each counted from the falling edge of
TCK that launches the bit.

.. table::

   ================================== ============================ ====== =========
   port                               figure                       period at 50 MHz
   ================================== ============================ ====== =========
   ``tms_i``, release of ``trst_ni``  settled                      25%    5 ns
   ``tdi_i``                          settled                      30%    6 ns
   ``port_tms_o``, ``port_trst_no``   valid after a change made by 25%    5 ns
                                      the hub's own registers
   ``port_tms_o``                     valid after a change of      30%    6 ns
                                      ``tms_i``
   ``port_tdo_i``                     settled                      10%    2 ns
   ``port_tdi_o``, ``tdo_o``          valid                        20%    4 ns
   ================================== ============================ ====== =========

Each hub therefore takes at most 1 ns to forward TMS and at most 2 ns to pass
TDO from ``port_tdo_i`` to ``port_tdi_o`` and ``tdo_o``. The figures at the
ports are those of the memory BIST and logic BIST TAPs (Interface
specification, Ports, TAP). The assertion of ``trst_ni`` reaches
``port_trst_no`` through asynchronous resets and is not timed.

The tree is a root hub and its children. The root's host TAP is the package's
JTAG pins, which must drive TMS, TDI and TRST settled by 20% and take the
root's ``tdo_o`` as settled at 30%. The root forwards TMS and TRST to a child
by 25%, the child's own input figure, and the child forwards TMS to its TAPs
by 30%. A child returns TDO by 20%, and the root's chain passes it on by 30%,
to the host and to the ports that follow the child. The TAPs behind a child
therefore keep the same figures as those behind the root.

APB slave
~~~~~~~~~

.. table::

   ============== === ===== ===========================================
   port           dir width description
   ============== === ===== ===========================================
   ``psel_i``     in  1
   ``penable_i``  in  1
   ``pwrite_i``   in  1
   ``paddr_i``    in  16    byte address, bits 1:0 ignored
   ``pwdata_i``   in  32
   ``pstrb_i``    in  4
   ``pprot_i``    in  3     passed to the engine bus, ignored otherwise
   ``prdata_o``   out 32    zero for writes and refused reads
   ``pready_o``   out 1     low while ``rst_ni`` is low
   ``pslverr_o``  out 1     valid with ``pready_o``
   ============== === ===== ===========================================

Engine bus
~~~~~~~~~~

.. table::

   ================= === ========== ===========================================
   port              dir width      description
   ================= === ========== ===========================================
   ``eng_psel_o``    out neng       one select per engine
   ``eng_penable_o`` out 1
   ``eng_pwrite_o``  out 1
   ``eng_paddr_o``   out 12         byte address in the engine's register map
   ``eng_pwdata_o``  out 32
   ``eng_pstrb_o``   out 4
   ``eng_pprot_o``   out 3
   ``eng_prdata_i``  in  neng x 32
   ``eng_pready_i``  in  neng
   ``eng_pslverr_i`` in  neng
   ================= === ========== ===========================================

Engine fuse ports
~~~~~~~~~~~~~~~~~

Each engine's memory BIST fuse port (``fuse_req_o``, ``fuse_addr_o``,
``fuse_ack_i``, ``fuse_data_i``, ``fuse_err_i``) connects to one slice.

.. table::

   =================== === ========== ===========================================
   port                dir width      description
   =================== === ========== ===========================================
   ``eng_fuse_req_i``  in  neng       request, held until acknowledged
   ``eng_fuse_addr_i`` in  neng x 5   macro index, stable while requested
   ``eng_fuse_ack_o``  out neng       one-cycle acknowledge
   ``eng_fuse_data_o`` out neng x 32  repair word, valid with the acknowledge
   ``eng_fuse_err_o``  out neng       error, valid with the acknowledge
   =================== === ========== ===========================================

Fuse array
~~~~~~~~~~

.. table::

   =================== === =========== ===========================================
   port                dir width       description
   =================== === =========== ===========================================
   ``fuse_rd_req_o``   out 1           read request, held until acknowledged
   ``fuse_rd_addr_o``  out FUSE_ADDR_W word address, stable while requested
   ``fuse_rd_ack_i``   in  1           one-cycle acknowledge
   ``fuse_rd_data_i``  in  32          word read, valid with the acknowledge
   ``fuse_rd_err_i``   in  1           read error, valid with the acknowledge
   ``fuse_pg_req_o``   out 1           program request, held until acknowledged
   ``fuse_pg_addr_o``  out FUSE_ADDR_W word address, stable while requested
   ``fuse_pg_data_o``  out 32          bits to blow, stable while requested
   ``fuse_pg_ack_i``   in  1           one-cycle acknowledge
   ``fuse_pg_err_i``   in  1           programming failed, valid with the
                                       acknowledge
   =================== === =========== ===========================================

The array must acknowledge every request, in any number of cycles. A request
may be acknowledged in its first cycle. The array is reset with ``rst_ni`` and
gives no acknowledge for a request raised before the reset. The hub raises its next request, with
a new address, in the cycle after an acknowledge at the earliest, and a read
and a program request are never high together. A blank word reads zero, and
programming sets to one the bits that are one in ``fuse_pg_data_o``. It
cannot clear a bit.

Results
~~~~~~~

.. table::

   ==================== === ===== =================================================
   port                 dir width description
   ==================== === ===== =================================================
   ``repair_ready_o``   out 1     the store is loaded, low during a load
   ``irq_o``            out 1     high while ``EVENT & IRQ_EN`` is non-zero
   ``hub_err_o``        out 1     sticky error, cleared through ``ERR``
   ==================== === ===== =================================================

Scan path
---------

Every link port is either linked or parked. A parked port gets TMS low, so
its TAP walks to Run-Test/Idle and stays there. A linked port gets the host's
TMS and follows the host TAP state by state. The scan path runs from
``tdi_i`` through the hub's own register (its instruction register in an IR
scan, the selected data register in a DR scan), then through the linked
ports in ascending index, to ``tdo_o``. A parked port is bypassed by a
multiplexer with no flop. Port ``p``'s ``port_tdi_o`` carries the path as it
stands in front of port ``p``, whether the port is linked or not. An IR scan
is therefore ``4 + sum of the linked TAPs' IR lengths`` bits long, and every
bit of the path changes on the falling edge of TCK.

The hub's ``tdo_o`` and ``tdo_oe_o`` follow the host TAP. Outside Shift-IR
and Shift-DR the hub's own register drives a low level into the path.

Instructions
~~~~~~~~~~~~

The host instruction register is 4 bits long and captures 4'b0101.

.. table::

   ========= ======== ========================================================
   code      name     data register
   ========= ======== ========================================================
   4'b0001   IDCODE   32-bit ``idcode``, selected in Test-Logic-Reset
   4'b0111   HUBNET   LINK register and SIB network
   others    BYPASS   one bit, captures zero
   ========= ======== ========================================================

HUBNET data register
~~~~~~~~~~~~~~~~~~~~

Bit 0 of each element is the one nearer TDO, and a scan value taken as an
integer, LSB first, maps bit ``p`` to chain position ``p`` counted from 0
next to the hub's TDO end of its own register.

.. table::

   ========= ================ ======================================
   position  element          length
   ========= ================ ======================================
   1         LINK             NPORT, bit ``p`` is port ``p``
   2         SIB status       1
   3         status segment   16, when SIB status is open
   4         SIB access       1
   5         access segment   44, when SIB access is open
   ========= ================ ======================================

With both SIBs closed the register is ``NPORT + 2`` bits long. The SIBs are
closed in Test-Logic-Reset and take the shifted value at Update-DR, which
opens or closes the segment for the next scan. Capture-DR loads LINK with the
links in effect and each SIB with its own state.

Status segment, captured at Capture-DR:

.. table::

   ===== ============== ==========================================================
   bit   name           meaning
   ===== ============== ==========================================================
   0     BUSY           a bridge access is in flight, or TARGET_READY is set
                        and the bridge's link is not yet back
   1     TARGET_READY   the repair side is out of reset (synchronized)
   2     ACC_ERR        the last access was refused, aborted or answered with
                        an error
   3     READY          snapshot of ``STATUS.READY``
   4     CMD_BUSY       snapshot of ``STATUS.BUSY``
   5     LOADING        snapshot of ``STATUS.LOADING``
   6     HUB_ERR        snapshot of ``hub_err_o``
   7     IRQ            snapshot of ``irq_o``
   10:8  reserved       zero
   11    LINK_LOST      a linked port lost power good since the last capture
   12    SNAP_VALID     a snapshot has arrived since the last TAP reset
   13    LINK_REFUSED   a link was refused since the last capture
   15:14 reserved       zero
   ===== ============== ==========================================================

Bits 3 to 10 come from one snapshot taken in a single ``clk_i`` cycle through
the bridge. LINK_LOST and LINK_REFUSED are flags of the TCK side. A
Capture-DR of HUBNET with SIB status open loads them and clears them at the
next falling edge of TCK, and Test-Logic-Reset clears them too. A flag set at
that edge is kept for the next capture. Update-DR of HUBNET rewrites every
LINK bit, so a scan that is meant for the SIBs alone shifts the captured LINK
value back in.

The access segment has the layout and the rules of the memory BIST's access
segment: bit 0 GO, bit 1 WRITE, bits 11:2 the word address (byte address
bits 11:2), bits 43:12 the write data. At Capture-DR it loads BUSY, ACC_ERR,
the address of the last launched access and the data of the last completed
read. An access reaches the hub's registers (offsets below 0x1000) through
the bridge with the same rules as an APB access. The engines are not reached
through the hub's bridge, because their own TAPs are linked for that.

Link rules
~~~~~~~~~~

All of the following act on edges of ``tck_i`` as the host TAP state stands
in that TCK cycle.

* Update-DR of HUBNET writes the shifted LINK value into the pending links at
  the falling edge of TCK in the Update-DR state.
* At every falling edge of TCK in Run-Test/Idle the pending links take
  effect. A port that is pending and whose synchronized power good is low
  before that edge is not linked, its pending bit is cleared, and
  LINK_REFUSED is set. Every TAP that changes between parked and linked is then in
  Run-Test/Idle with the host.
* In Test-Logic-Reset, reached by TMS, every falling edge of TCK parks every
  port and clears the pending links. ``trst_ni`` low does the same at once.
* Every ``port_trst_no`` is low from the rising edge of TCK at which the host
  enters Test-Logic-Reset to the first falling edge after the rising edge at
  which it leaves, and while ``trst_ni`` is low. A parked TAP then walks to
  Run-Test/Idle on TMS low.
* ``port_ready_i`` passes a reset-style synchronizer of two flops on the
  falling edge of TCK that a low level clears at once, without TCK. While the
  synchronized power good of a port is low, the port is treated as parked
  (TMS low, bypassed) and its ``port_trst_no`` is low. At the next falling
  edge of TCK a linked port is parked, its pending bit is cleared and
  LINK_LOST is set, so it stays parked until software links it again. A low pulse of
  any width, with TCK running or stopped, therefore parks a linked port and
  sets LINK_LOST at the next TCK edge, and a TAP that powers up again comes
  up reset and parked. The synchronized power good rises at the second
  falling edge of TCK after ``port_ready_i`` rises.

When a link update and a fall of power good meet in one TCK cycle, the fall
wins: a pending port is refused and a linked port is lost. TRST during a scan
through linked ports parks and resets every port, and the scan in flight is
lost.

The register ``LINK`` shows the links in effect, each bit taken into a flop on
the rising edge of TCK and passed alone from there through a two-flop
synchronizer into ``clk_i``. Each LINK_REFUSED and
LINK_LOST of the TCK side also sets the event bit of the same name in
``EVENT``, through a pulse of one TCK period that crosses into ``clk_i``,
where its rising edge raises the event. A reset of either domain therefore
raises no event of its own.

Repair data
-----------

Fuse records
~~~~~~~~~~~~

Repairs are kept in the fuse array as two-word records on word pairs from
word 0. Pair ``k`` holds the header in word ``2k`` and the repair word, in
the memory BIST's fuse word layout, in word ``2k + 1``.

.. table::

   ======= =========== ======================================================
   bits    field       meaning
   ======= =========== ======================================================
   31:30   MARKER      2'b11 in a complete record
   29      VOID        the record is void
   28:16   reserved    zero
   15:13   ENGINE      engine index
   12:8    MACRO       macro index
   7:0     CRC         CRC-8 of the record
   ======= =========== ======================================================

The CRC is computed over 56 bits: header bits 31:8 with MARKER and VOID taken
as zero, then the repair word, most significant bit first. The polynomial is
x^8 + x^2 + x + 1 (8'h07), the initial value 8'hFF, with no reflection and no
final inversion.

The load reads the pairs in order and classifies each:

.. table::

   =========== ===============================================================
   class       rule
   =========== ===============================================================
   blank       both words read zero without error
   void        the header read without error and has VOID set
   valid       both words read without error, MARKER 2'b11, VOID clear,
               reserved bits zero, CRC correct, ENGINE below ``neng``, MACRO
               below 24
   bad         any other pair, counted in ``LOAD_ERR_CNT``
   =========== ===============================================================

A valid record writes its repair word into store word (ENGINE, MACRO), so a
later record of one macro replaces an earlier one. The next free pair is the
one after the last pair that is not blank, or pair 0 when every pair is
blank. ``FUSE_NEXT`` shows it as a word index. A pair that read blank once
and with an error another time can therefore never move a later record in
front of an earlier one.

Load
~~~~

At the release of ``rst_ni`` and on RELOAD, ``repair_ready_o`` is low. The
hub writes zero into every store word and clears every DIRTY and HELD bit,
then reads the fuse words from 0 to ``fuse_words - 1`` with one request
outstanding, and writes each valid record into the store when its repair
word arrives. ``LOAD_ERR_CNT`` counts the bad pairs (saturating at 255).
When the last word has arrived, ``repair_ready_o`` rises, ``FUSE_NEXT`` is
set and ``LOAD_DONE`` is raised, with ``LOAD_ERR`` too when ``LOAD_ERR_CNT``
is not zero. With the array answering in 4 cycles (the acknowledge in the
fourth cycle of each request), a default hub is ready within 1,500 cycles of
the release of ``rst_ni``.

Repair store
~~~~~~~~~~~~

Store word ``24*e + m`` holds the repair word of macro ``m`` of engine ``e``
with two parity bits (even parity of bits 15:0 and of bits 31:16) in one
single-port RAM. Beside each word sit two flags in flops:

* DIRTY: the word is not yet in the fuses. It is set by a collect that
  changes the word and by a window write that changes it, and cleared by a
  load and by the PROGRAM that writes its record.
* HELD: the engine may hold a copy that differs for a reason other than a
  field repair. It is set by a window write and by an answer with
  ``fuse_err``, and cleared by a clean answer and by a load. An answer whose
  store read comes before a write to the same word that is granted before
  the answer's HELD update sets HELD instead of clearing it, because the
  engine then holds the word from before the write.

The store's users are the fuse server, the fuse controller, the collector
and the register window, one RAM access per cycle. The server has priority.
The other three take turns in round robin, and one of them that has waited 6
cycles is served before the server. The fuse controller and the collector
never run together. Every user other than the server is granted within 9
cycles of its request.

Serving the fuse ports
~~~~~~~~~~~~~~~~~~~~~~

Engine ``e``'s request for macro ``m`` is answered with store word ``24*e +
m`` and ``fuse_err`` low. A word whose parity is wrong is answered with
``fuse_err`` high and data zero. That answer sets the word's HELD bit, raises
``PARITY_ERR`` and sets ``hub_err_o``. The memory BIST then drops the word
and its POST finds the defects again. A clean answer clears HELD. A request
for a macro index of 24 or more is answered with ``fuse_err`` high and data
zero without a store access, and changes no flag.

Requests are not answered while ``repair_ready_o`` is low. They wait, and
are answered after the load. The server takes the engines in round robin, so
with every engine requesting at once each request is acknowledged within 12
cycles of the first cycle in which it is seen with ``repair_ready_o`` high.

A request is taken only while its engine's ``eng_rst_ni`` is high. If
``eng_rst_ni`` is low in any cycle from the request's grant to the cycle of
its acknowledge, the answer is dropped and no acknowledge is given. An answer
in flight when ``repair_ready_o`` falls is dropped too, and the request is
answered after the load. A dropped answer still updates HELD and raises
``PARITY_ERR`` as its store read found the word. A
request still high after the reset is taken again as a new one, so a short
engine reset never leaves the engine with the answer to an older request.

Collect
~~~~~~~

A collect starts on a write of COLLECT to ``CTRL``, or when the period
counter reaches ``COLLECT_PERIOD`` (zero is off). The counter counts cycles
while ``repair_ready_o`` is high and restarts at every collect start, so
periodic collects start at least ``COLLECT_PERIOD`` cycles apart. A periodic collect
that falls due is held for one cycle, in which ``STATUS`` shows BUSY and
PERIODIC. A command or a window write accepted in that cycle, or a command or
a window write that is running, goes first, and the periodic collect starts
when it ends. A write of ``COLLECT_PERIOD`` restarts the counter and drops a
periodic collect that waits for a command or a window write. A periodic
collect whose held cycle is the cycle in which the register file takes the
write, or one of the two cycles after it, still starts, unless a command or a
window write taken in that held cycle makes it wait: it is then dropped. The
register file takes an APB write in the first cycle of its access phase
unless it waits for a bridge access (Registers). It takes a bridge write in a
cycle between the write's Update-DR and the clearing of BUSY in the access
segment, which is not specified further. ``COLLECT_MASK`` is sampled when a
collect starts, and both kinds take its engines in ascending order. For each
engine the collector:

1. reads ``STATUS`` (offset 0x00C) and skips the engine unless MEM_READY
   (bit 2) is set;
2. for each macro ``m`` from 0 to 23, reads ``REPAIRm`` (0x180 + 4m), then
   ``ORIGINm`` (0x480 + 4m), and reads store word ``(e, m)``;
3. copies ORIGIN's UNREPAIRABLE bit (bit 5) into ``UNREP`` bit ``m`` of the
   engine;
4. leaves the macro when ORIGIN's PENDING bit (bit 4) is set, when none of
   ORIGIN's bits 2:0 is set (every entry came from the fuse port, so the
   engine holds no field repair of it), when the store word is HELD, or
   when the store word has a parity error (which raises ``PARITY_ERR`` and
   sets ``hub_err_o``);
5. otherwise, when the repair word differs from the store word, writes it
   into the store, sets DIRTY and raises ``CHANGED``.

A ``PSLVERR`` on any of the engine's reads, or ``eng_rst_ni`` low in any
cycle from the start of its ``STATUS`` read to the end of its last read (a
gap between two of its reads included),
skips the rest of that engine and raises ``COLLECT_ERR``. A macro whose two
reads did not both end without error and before the reset is not written. A
repair applied during a collect is taken by the next collect. Transfers follow
each other with no idle cycle, so a collect of eight ready engines with one
wait state each, without pass-through traffic, takes about 1,200 cycles and
ends within 2,000. ``COLLECT_DONE`` is raised at every end of a collect and
shows from the cycle after the first one in which ``STATUS`` shows BUSY
clear.

The ORIGIN rule keeps an engine's stale copy out of the store. After a load
clears HELD (a RELOAD that mends a parity error, or ``rst_ni``), an engine
can still hold a word that it was served before, or none at all after an
answer with ``fuse_err``. Such a word has no field entry, so it is never
taken for a field repair.

Program
~~~~~~~

PROGRAM appends one record for every DIRTY store word, in store order. For
each word, starting at the next free pair:

1. If ``FUSE_NEXT`` equals ``fuse_words`` (no free pair is left), raise
   ``FUSE_FULL`` and end the command.
2. Read both words of the pair. If either is not zero or reads with an error,
   pass over the pair (``FUSE_NEXT`` advances by 2) and go back to step 1.
3. Program the repair word into word ``2k + 1``.
4. Program the header without its marker (MARKER 2'b00, VOID clear, ENGINE,
   MACRO, CRC) into word ``2k``.
5. Read back word ``2k + 1``, then word ``2k``. Each must equal what was
   programmed.
6. Program the marker alone (32'hC000_0000) into word ``2k``.
7. Read back word ``2k``. It must equal the whole header.
8. On success, clear the word's DIRTY bit and advance ``FUSE_NEXT`` by 2.

PROGRAM reads each DIRTY word from the store before step 1. A word with a
parity error raises ``PARITY_ERR`` and sets ``hub_err_o``, gets no record,
stays DIRTY, and PROGRAM goes on with the next DIRTY word, so a corrupted
word never reaches the fuses.

A read-back that differs, a read with ``fuse_rd_err_i`` or a program step
acknowledged with ``fuse_pg_err_i`` in steps 3 to 7 fails the record. The
hub then programs VOID alone (32'h2000_0000) into word ``2k`` without a
read-back, advances ``FUSE_NEXT`` by 2, and writes the record once more from
step 1. A second failure of the same word raises ``PROG_FAIL``, sets
``hub_err_o``, leaves the word DIRTY and ends the command. Each program step
writes only its own bits, so no bit outside the target pair is ever written,
a repair word is written once, and a header is written as its body, then its
marker, then VOID. ``PROG_DONE`` is raised at every end of PROGRAM and shows
from the cycle after the first one in which ``STATUS`` shows BUSY clear.

A record cut by ``rst_ni`` or by power loss after step 3 or 4 has no marker
and loads as bad, and one cut after step 6 is complete. Because the marker
is written last, a cut record never loads as a valid one and never replaces
an earlier record.

Commands
~~~~~~~~

``CTRL`` takes one command a write: COLLECT, PROGRAM, RELOAD or ABORT.

* COLLECT, PROGRAM and RELOAD run one at a time. A command written while one
  runs, a periodic collect included, or while a load runs, is refused.
* ABORT stops a collect after the macro whose reads have started (after the
  ``STATUS`` read when it comes during that read), and a
  PROGRAM after the record in progress (with its second attempt, if one has
  started). ABORT with no collect or PROGRAM running is ignored without error.
  A RELOAD runs to its end.
* A PROGRAM with no DIRTY word, and a COLLECT with ``COLLECT_MASK`` zero, end
  at once and raise their DONE events.

Engine bus
----------

Offset ``0x1000 * (e + 1) + a`` of the hub's APB slave, for ``e`` below
``neng``, is offset ``a`` of engine ``e``'s memory BIST, carried out on the
engine bus with ``eng_psel_o`` bit ``e``. The bus carries one transfer at a
time in the APB protocol: a setup cycle, then access cycles until
``eng_pready_i``. The pass-through and the collector take turns: when both
wait as the bus frees, the one that did not have the last transfer goes
next.

``eng_penable_o`` and the other shared lines go to every engine. The memory
BIST requires ``penable_i`` only with its own ``psel_i``, so each engine's
``penable_i`` is ``eng_penable_o`` gated with its bit of ``eng_psel_o``.

A pass-through transfer starts in the cycle after the hub's setup phase when
the bus is free, so ``pready_o`` rises at most one collector transfer plus 2
cycles after the length of the engine's own transfer. ``pslverr_o`` and the
read data are the engine's, also when the engine answers with ``PSLVERR``.
``eng_paddr_o`` bits 1:0 are zero. The collector's reads drive
``eng_pstrb_o`` and ``eng_pprot_o`` as zero. While a pass-through waits for
the engine bus, the register file goes on serving bridge accesses.

A transfer is never started to an engine whose ``eng_rst_ni`` is low: a
pass-through then ends with ``PSLVERR`` in its first access cycle, and a
collector read counts as cut by the reset. If ``eng_rst_ni`` of the selected
engine is low in a cycle of the transfer, the transfer ends in that cycle with
an error, and ``eng_psel_o`` and ``eng_penable_o`` are low in the next cycle.
The bus therefore never waits on an engine in reset (whose ``pready_o`` stays
low). A pass-through ended this way changes nothing in the hub and raises no
event.

Registers
---------

The register file answers on APB and through the bridge, and serves one
access at a time with the same rules for both: an access that meets one from
the other port in the same cycle is served after it, APB first, and an access
that arrives while a store window access of the other port runs waits for it
to end. A pass-through access is not served by the register file, so the
other port's accesses go on while it waits for the engine bus. The second of
two accesses is taken under the ordinary rules, so it is refused only where
those rules refuse it. A hub register access takes one wait state
(``pready_o`` rises in the second cycle of the access phase). A store window
access waits for the store, at most 24 cycles in all for a write, which reads
the word first, and a pass-through access takes the engine bus transfer.

.. table::

   ============== ================== ====== ==================================================
   offset         name               access fields
   ============== ================== ====== ==================================================
   0x000          ``ID``             RO     32'h4855_4201
   0x004          ``CTRL``           WO     [0] COLLECT, [1] PROGRAM, [2] RELOAD, [3] ABORT,
                                            reads zero
   0x008          ``COLLECT_MASK``   RW     [neng-1:0] engines of a collect, reset all set
   0x00C          ``COLLECT_PERIOD`` RW     [23:0] cycles between periodic collects, 0 is
                                            off, reset 0
   0x010          ``STATUS``         RO     [0] READY, [1] BUSY (a command runs), [3:2] CMD
                                            (0 none, 1 COLLECT, 2 PROGRAM, 3 RELOAD), [4]
                                            LOADING (a load runs), [5] PERIODIC (the running
                                            collect is periodic), [6] HUB_ERR
   0x014          ``EVENT``          W1C    events, see below
   0x018          ``IRQ_EN``         RW     [11:0] enable of each event, reset 0
   0x01C          ``FUSE_NEXT``      RO     [8:0] word index of the next free pair
   0x020          ``LOAD_ERR_CNT``   RO     [7:0] bad pairs of the last load
   0x024          ``ERR``            W1C    [0] HUB_ERR, the state of ``hub_err_o``
   0x028          ``LINK``           RO     [NPORT-1:0] links in effect
   0x040 + 4e     ``DIRTYe``         RO     [23:0] DIRTY bits of engine ``e``
   0x060 + 4e     ``HELDe``          RO     [23:0] HELD bits of engine ``e``
   0x080 + 4e     ``UNREPe``         RO     [23:0] UNREPAIRABLE bits of engine ``e`` from
                                            the last collect that read them
   0x400 + 0x80e  ``STORE``          RW     store word of engine ``e``, macro ``m``, the
   + 4m                                     fuse word layout
   ============== ================== ====== ==================================================

LOADING is set during the load at the release of ``rst_ni`` and during a
RELOAD. BUSY is set while COLLECT, PROGRAM or RELOAD runs, so the load after
a reset shows LOADING with BUSY clear and CMD 0, and a RELOAD shows both with
CMD 3.

.. table::

   ===== ================ ===========================================================
   bit   event            raised
   ===== ================ ===========================================================
   0     LOAD_DONE        a load ended
   1     LOAD_ERR         a load ended with ``LOAD_ERR_CNT`` not zero
   2     COLLECT_DONE     a collect ended
   3     COLLECT_ERR      a collect skipped an engine for ``PSLVERR`` or a reset
   4     CHANGED          a collect wrote a store word
   5     PROG_DONE        a PROGRAM ended
   6     PROG_FAIL        a record failed twice
   7     FUSE_FULL        PROGRAM found no free pair
   8     PARITY_ERR       a store word had a parity error
   9     CMD_REJECT       an access was refused
   10    LINK_REFUSED     a link was refused
   11    LINK_LOST        a linked port lost power good
   ===== ================ ===========================================================

An event raised in the cycle of a write that clears it stays set.
``hub_err_o`` is set by ``PROG_FAIL`` and ``PARITY_ERR`` and stays set until
a write of 1 to ``ERR`` bit 0. ``irq_o`` is registered.

Store window
~~~~~~~~~~~~

A read of ``STORE`` returns the store word. A word with a parity error is
returned as read with ``PSLVERR``, and raises ``PARITY_ERR`` and sets
``hub_err_o``. A write of ``STORE`` reads the word, writes the new value with
fresh parity, sets HELD, and sets DIRTY only when the value differs from the
word read or the word read had a parity error. A write answers OKAY in both
cases and raises no ``PARITY_ERR``. Software can therefore restore
a saved repair image without fuses and without making the unchanged words
DIRTY. A write sets HELD even when it leaves the word unchanged, so a field
repair that an engine made before the write is collected only after the
engine has been served that word again. Software therefore restores an image
before the engines are released.

Refused accesses
~~~~~~~~~~~~~~~~

A refused access changes nothing, answers with ``PSLVERR`` (the access error
bit on the TAP side) and raises ``CMD_REJECT``. The following are refused:

* an access to an unmapped offset (below 0x1000, or above the last engine's
  window), a write to a read-only register, or a write with ``pstrb_i`` other
  than 4'hF to an offset below 0x1000 (``STORE`` included);
* a write to ``CTRL`` of any value other than 1, 2, 4 or 8, or with
  COLLECT, PROGRAM or RELOAD while a command or a load runs;
* a write to ``STORE`` while a command or a load runs, and a read of
  ``STORE`` while a load runs;
* an access to a ``STORE`` offset whose macro is 24 or more, or an access
  to ``DIRTYe``, ``HELDe``, ``UNREPe`` or ``STORE`` of an engine ``e`` at or
  above ``neng``.

Bits of ``COLLECT_MASK`` at or above ``neng`` and bits of ``LINK`` at or
above NPORT read zero and ignore writes.

A pass-through access to an engine in reset is not refused. It ends with
``PSLVERR`` and raises no event.

Requests that meet
------------------

.. table::

   ===================================== ===========================================================
   requests                              outcome
   ===================================== ===========================================================
   two commands, APB and bridge          the APB one is taken first, the other under the
                                         ordinary rules (refused while a command runs)
   a command and a window write          served in order, the window write is refused when a
                                         command was accepted first
   a collect or window write and a fuse  order free: the answer is the store word from before or
   request on one store word             after the write, whole, and HELD is set when the answer
                                         holds the word from before the write
   a periodic collect and a ``CTRL``     the ``CTRL`` command is taken, the periodic collect
   command in one cycle                  starts when it ends
   a link update and a power-good fall   the fall wins (Link rules)
   in one TCK cycle
   a pass-through and an engine reset    ``PSLVERR``, no hang
   ``rst_ni`` during PROGRAM             the command ends, the cut record loads as bad or blank,
                                         or as valid when only its VOID was cut
   TRST during a scan through linked     every port is parked and reset
   ports
   ABORT and the end of a command        order free, ABORT is ignored when the command has ended
   ===================================== ===========================================================

Resets
------

``rst_ni`` alone clears the store, DIRTY, HELD, ``UNREP``, the events and
every register to its reset value, ends any command and the engine bus
transfer in flight, drops ``repair_ready_o`` and reloads the fuses at its
release. Fuse requests wait until the store is ready again. A fuse program
request in flight is withdrawn, so the array may hold a partly written
record, which the next load classifies as bad. ``pready_o`` is low during the
reset. A transfer whose access phase goes on across the release of ``rst_ni``
is answered with ``PSLVERR`` in its first access cycle after the release and
changes nothing, because the hub cannot tell whether it acted before the
reset. A transfer whose setup phase comes after the release is served as
usual.
The bridge's engine half is reset, so an access from the TAP side is aborted
with ACC_ERR.

``trst_ni`` alone resets the host TAP, parks every port, clears the pending
links and the TCK flags, and holds every ``port_trst_no`` low. The repair
side carries on, and an access already taken by the engine half of the bridge
completes once.

An engine's ``eng_rst_ni`` alone drops that engine's fuse answers in flight
and cuts its engine bus transfer and its part of a collect. Nothing else
changes.

No port accepts a transfer while the logic behind it is in reset.
