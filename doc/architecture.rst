Architecture
============

One controller sits beside each DEFLATE engine and owns the test and repair
of its 24 SRAM macros. Every macro port passes through a collar, so the
engine reaches its memories through the block. The block runs on the engine
clock (480 MHz) and has a second clock, TCK, for its TAP. The APB slave is
synchronous to the engine clock.

.. code-block:: text

               APB4              TAP (TCK)         fuse box
                 |                   |                 |
           +-----v-----+     +-------v--------+   +----v-------+
           | cmb_regs  |<--->| cmb_access     |   | cmb_repair |
           |           |     |  cmb_tap       |   | fuse load, |
           |           |     |  cmb_ijtag     |   | repair     |
           |           |     |  cmb_bridge    |   | registers  |
           +-----+-----+     +----------------+   +----+-------+
                 |                                   ^ | remap
           +-----v-----+     +-------------+  runs   | |
  quiesce  | cmb_sched |---->| cmb_march   |<--------+ |
  <------->| windows,  |     | sequencer,  |           |
  ECC ---->| slices    |     | tree, order |           |
           +-----------+     +--+-------^--+           |
                          ops   |       | records      |
           engine  +------------v-------+--------------v--------+  macros
          ========>| 16 x cmb_collar_2p  8 x cmb_collar_1p      |=========>
          <========| spare rows, column shift, compare, record |<=========
                   +-------------------------------------------+

.. table::

   ====================== ============================================== ==========================================
   unit                   modules                                        job
   ====================== ============================================== ==========================================
   collars                ``cmb_collar_2p``, ``cmb_collar_1p``,          functional pass-through, test mux, spare
                          ``cmb_spare_rows``, ``cmb_steer``,             rows, column shift, expected data,
                          ``cmb_check``                                  compare, fail records, capture
   March engine           ``cmb_march`` and its submodules               program store, March C- table, op
                                                                         sequencing, distribution tree, fail
                                                                         order, stop-on-fail, capture
   repair manager         ``cmb_repair``, ``cmb_repair_flow``            fuse load, repair register file,
                                                                         spare tests, apply, retest
   scheduler              ``cmb_sched``, ``cmb_sched_win``,              POST waves under the budget, release
                          ``cmb_qsc``, ``cmb_ecc``                       wait, quiesce windows, software
                                                                         runs, slicing, ECC triggers
   access and registers   ``cmb_access``, ``cmb_tap``, ``cmb_ijtag``,    IEEE 1149.1 TAP, SIB network, TCK to
                          ``cmb_bridge``, ``cmb_regs``,                  clock handshake, APB register file
                          ``cmb_regs_read``, ``cmb_regs_pkg``,
                          ``cmb_sync``
   transparent tester     ``cmb_tt_word`` (in each history collar),      one-word read, complement, check and
                          ``cmb_transparent``                            restore on idle slots, sweep control
   redundancy analyzer    ``cmb_bira``, ``cmb_bira_lane``,               bounded fail stores with online
                          ``cmb_bira_alloc``                             must-repair, final allocation
   fault response         ``cmb_fault``                                  stream fences, machine-check error,
                                                                         job retry
   common                 ``cmb_pkg``, ``cmb_top``                       configuration, types, top level
   ====================== ============================================== ==========================================

Configuration
-------------

Every size comes from one ``cmb_cfg_t`` value in ``cmb_pkg``: macro counts
and geometries per class, ``max_active``, the fail store size, the program
store depth and the IDCODE. ``CMB_CFG_DEFAULT`` is the product.
``CMB_CFG_SMALL`` (two history, one hash-head and one Huffman macro of a few
dozen rows) elaborates as ``cmb_top_small`` for short simulations and layout
trials. ``CMB_CFG_PROOF`` gives the 8-word, 4-bit collar of the proofs. The
collars take their request structs as type parameters, defined in
``cmb_top`` from the configuration.

Collars
-------

The functional path through a collar is combinational. The engine's address
reaches the macro through the test mux alone. Write data passes the column
shift into the physical word. Read data passes the reverse shift and the
spare-row substitution, each a 2:1 mux whose select was registered when the
read was issued. The remap compare runs beside the address path and only
feeds registers, so it never lengthens the path to the macro.

The two spare rows of a macro are flops in ``cmb_spare_rows``. A write to a
remapped row also writes the macro row, which is then unused. The spare row
takes the write one cycle after issue through a registered write stage, so
the remap compare drives two flops instead of the enables of a whole row. A
read registers only which spare row it needs and selects that row in its
return cycle. The two delays match, so a read sees exactly the writes issued
before it: a read and a write of one remapped row in one cycle return the
old data, as the macro does, and a read in the next cycle returns the new
data. A forwarding mux would do the same for plain data, but it would hide
a stuck cell of the spare row on that read, which the row itself shows.

The test path is registered at every stage. An op from the distribution
tree enters the collar's op register and goes to the macro (or to a spare
row). The read data is registered in the next cycle, together with the
expected word, which the collar builds from the op's background, polarity
and row parity. The compare stage gives the masked mismatch vector and the
record stage the lowest failing column and a multi-bit flag. A record
leaves the collar exactly ``REC_LAT`` (5) cycles after its op arrived. The
collar keeps the expected and read words of its last few compares, so that
the March engine can load one into the collar's capture register
``CAP_LAT`` (4) cycles later.

March engine
------------

The sequencer holds the current element and the next one, so it issues one
op every cycle with no gap at a row or element boundary. Software runs take
the 16-element program store, automatic runs the constant March C- table.
Ops pass a registered distribution tree of two stages, so all macros of a
run move in lockstep and the records of one op arrive in one cycle.

The fail order is op first, then macro index. The records of one cycle are
turned into a fail vector, a registered prefix count per macro and a
popcount. The remaining skip count is updated from the popcount every cycle,
and the macro whose prefix count equals the remaining skip is the one that
stops the run or gives the first fail. Its capture is loaded ``CAP_LAT``
cycles after its record. Ops issued before the stop is known still reach the
macros, so the contents of the macros after a stop-on-fail run are
unspecified.

Transparent tester
------------------

Each history collar holds a word engine (``cmb_tt_word``) with the holding
register, so that the dependent ops of a word never cross the block. The
engine's port enables select the macro address through the existing test
mux, so the tester takes a port only in a cycle the engine leaves idle and
the engine never stalls. The hold-window hit is decided when a read is
issued and is registered with the spare-row select, giving the third 2:1 mux
on the read return path. An engine write to the word is compared against
the word under test and registered, and the registered abort blocks every
later op of that word.

Within a pass the collar walks the addresses itself, from the first word to
the last one that ``cmb_transparent`` gives it, so the next word's R1 is
offered in the cycle after the restore is accepted. ``cmb_transparent``
selects one collar at a time, moves only at a word boundary, keeps the
counts and passes over macros that a March run holds. The scheduler holds a
software run until the tester has left the run's history macros.

Redundancy analyzer
-------------------

``cmb_bira`` binds the macros of a run to ``max_active`` lanes in index
order and registers each record after the binding mux. A further lane is
bound to the history macro of each transparent pass and takes the records of
its failing checks. A lane
(``cmb_bira_lane``) keeps eight entries and the must-repair lines, and
compares and updates in one registered stage, so the next record already
sees the result and one record a cycle is taken on every lane. When the run
ends, ``cmb_bira_alloc`` takes one lane per cycle through a four-stage
pipeline that scores every candidate column in parallel and picks the
cheapest by pairwise compares. A pass that ends with fails goes to the
allocator two cycles later, ahead of a run's lanes, whose step is held for
that cycle. Its result is written six cycles after the pass ends. An assertion checks every repairable proposal
against the stored fails. The scheduler holds the next run until the
analyzer is idle, which is at most 13 cycles after the last run's done with
eight lanes.

Repair manager and scheduler
----------------------------

After reset release the repair manager reads the 24 fuse words, one request
at a time, checks each entry and writes the accepted ones into the repair
register file that drives the collars' remap. The scheduler then runs POST
in waves of ``BUDGET`` macros, deepest class first, or waits for the release
bit when POST is disabled. The wave order is a constant table built from the
configuration, walked by a registered pointer.

After ``mem_ready_o`` every destructive run needs a quiesce window.
``cmb_qsc`` runs the four-phase handshake and its time-out and carries no
request fields, which lets the logic BIST reuse it as it is. The scheduler
picks the next request from the waiting software run, a due slice or table
test and the pending repairs, in that order, and ``cmb_sched_win`` holds the
requested streams and tables from the request until it falls. The window is
the set of requested macros whose stream was not live at the acknowledge. The
scheduler makes the window's own run, waits for the analyzer, then hands the
window to the repair manager and drops the request only when no pending
repair of a window macro is left. During POST and while the block waits for
the release, every macro counts as being in the window.

The repair manager keeps one pending repair per macro, taken from the
analyzer's proposal. It carries out one repair at a time as a short sequence
of runs on that macro, each requested from the scheduler: the spare test in
physical space, a re-analysis when the spare test found a new bad cell, the
apply and the retest. A repair starts only when its macro's collar is out of
transparent mode and the analyzer is idle, because an apply that needs no
spare test comes before any run, and runs are the only step the scheduler
holds for the tester and the analyzer. The window already blocks the tester,
so the wait is at most one word and the allocation of the pass it may have
ended. The spare test's fail records are read straight from the macro's
collar and merged into the analyzer's defect record. A pending repair is
offered to the analyzer as must-repair lines whenever a lane is bound to its
macro, so a second sighting of the same fault is absorbed. The allocator
runs again on a fail map rebuilt by the re-analysis rather than on a kept
one, which costs one March of the macro and needs no extra fail store.

``cmb_ecc`` counts correctable events per macro and keeps a trigger per
macro. A history trigger becomes a TARGET_GO of the transparent tester, and
a table trigger makes a test of the tables due.

Fault response
--------------

The repair manager decides which words are unrepairable results, because it
already does so for ``ORIGIN.UNREPAIRABLE``. For the macro under repair only
the flow's outcome counts. The flow passes an unrepairable verdict on in the
cycle of its ``ANA`` word, so the word of a repair run and the outcome it
decides are one result. For every other macro an unseeded unrepairable word
is a result. The repair manager registers one pulse per result, and
``cmb_fault`` updates the fences in the next cycle, so a fence follows the
result by two cycles. It acts on every result rather than on a change of the
verdict, so a fence that software cleared comes back. The fenced history
macros are added to the macros that the transparent tester passes over, and
a collar under transparent test keeps its mode until the tester has left it
at a word boundary, so the fence never cuts a word between its complement
and its restore.

Access and registers
--------------------

The TAP decodes a 4-bit instruction register and, under the IJTAG
instruction, shifts the SIB chain. The access segment launches register
reads and writes through the bridge, a four-phase handshake built on
``cmb_sync``. A continuous second handshake carries the status word from the
engine domain as one snapshot, and a third carries the diagnostic capture
on request. The engine half of the bridge acts on the rising edge of a
request only and, after its own reset, waits to see the request low before
it takes a new one. This holds for the accesses and both snapshots, and the
TCK half drops a pending snapshot request while target-ready is low, so that
a short ``rst_ni`` pulse can neither change a held word under the copy nor
leave a request unanswered. Target-ready crosses through two TCK flops that
only ``trst_ni`` resets.

The register file serves the APB slave and the bridge. An APB access takes
one wait state. When both meet in one cycle the APB access goes first.

Timing
------

The whole block is synthesized against the ASAP7 slow-corner RVT libraries
at 480 MHz (``make synth``). Synthesis and layout read one SDC
(``syn/cmb.sdc``). Its port delays refer to a virtual copy of the engine
clock, so the block's clock tree latency is not handed to its input paths as
extra time. They start from the figures of the flow's macros and leave the
collar 30% of the cycle for its functional path, as the next subsection
derives. The APB, fuse box, job scheduler and error ports get half the cycle
on each side.

TCK runs at up to 50 MHz. TMS, TDI and the release of TRST are timed from
the falling edge of TCK that launches them upstream, and ``tdo_o`` from the
falling edge that launches it to the rising edge downstream, each with the
figure that the interface specification gives (Ports, TAP). The figures leave
a hub between two TAPs its own share of each half period, so the TAP meets
them behind a root hub and behind a child hub alike. The paths between
TCK and ``clk_i`` are held to one ``clk_i`` period, without the latency of
either clock tree, and have no hold check, because the clocks have no phase
relation. Every word that crosses is taken at least two edges of the
capturing clock after its request or acknowledge has passed the first flop of
its synchronizer, so the bound leaves the word at least one ``clk_i`` period
to settle before it is taken.

The collar delay of a functional path is its arrival at the output port
less its input delay, and the collar is given 625 ps. The engine's read-data
budget leaves a register in a collar 993 ps to reach ``eng_*_rdata_o``. The
largest fan-outs on these paths are the history write enable, which selects
every bit of the macro's write data, and the spare-row select of a table
collar (``use_spare_q``).

Several paths are registered or restructured to meet the clock. The APB
request is registered in the setup phase and decoded there into block and
word selects, so the read mux is an AND-OR of registered selects (a
transfer whose setup phase falls in reset is taken in its first access cycle
and gets a second wait state). The START check reads a registered verdict
on the row range of a software run, so it does not wait for the check of
every macro's depth. The verdict is kept both for the registers as they stand
and for the registers as the write of the cycle leaves them, and a flop set
by an accepted write picks the second, so a START from the other port in the
next cycle is judged by the new values. The analyzer's
allocation registers the picked rows before it places them. The spare-row
write is registered, as the collar section describes. The engine's write
enable selects between two words that are already column-shifted, so it
meets one mux level on its way to the macro. The ECC unit picks its next
target by isolating the lowest set bit instead of walking the macros.

The measured figures (worst slack per clock, cells and registers, the
collar's functional paths before and after layout, the layout at both
corners and the equivalence proofs) are given in the Measured results
section of the README, each with the make target that measures it
(``make synth``, ``make pnr`` or ``make netlist``).

Macros in the reference flow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each macro class is padded onto the SRAM macros of the flow's ASAP7
platform, placed side by side so that no read mux is needed. The flow has no
two-port macro of 2048 rows, so the history macro takes the size and timing
of a one-port pair and both of its ports are given the figures of that pair.
The flow's one two-port macro, the register file, has the same figures.

.. table::

   ========== ============ ==================== ============= ==============
   class      rows x bits  flow macro           tiling        padding
   ========== ============ ==================== ============= ==============
   history    2048 x 73    ``fakeram7_2048x39`` 2 wide        5 bits
   hash head  1024 x 65    ``fakeram7_2048x39`` 2 wide        1024 rows,
                                                              13 bits
   Huffman    512 x 37     ``fakeram_512x8``    5 wide        3 bits
   ========== ============ ==================== ============= ==============

The Liberty files of both macros give one typical corner and the same
figures on every pin: 218 ps from clock to read data, and 50 ps of setup
and of hold on address, data and enables. The SDC starts its macro
budgets from these figures and allows 150 ps for the wiring between a
collar and its macro and the skew between their clocks. The earliest read
data is taken at half the access time because the macros have no fast
corner. The collar keeps 625 ps (30% of the cycle) on each functional path
and the engine gets the rest.

.. table::

   ======================= ============================ ===========================
   ports                   maximum delay                minimum delay
   ======================= ============================ ===========================
   macro read data in      218 + 150 = 368 ps           218 / 2 = 109 ps
   macro request out       50 + 150 = 200 ps            -50 ps (macro hold)
   engine request in       2083 - 625 - 200 = 1258 ps   104 ps (5%)
   engine read data out    2083 - 625 - 368 = 1090 ps   0 ps
   ======================= ============================ ===========================

Layout
~~~~~~

The full design is past the 40,000 cells above which the specification takes
the layout at reduced sizes or unit by unit. Two designs are laid out with
one configuration and the block's SDC (``syn/config.mk``, ``syn/cmb.sdc``), the
design being picked by ``DESIGNS``:

* ``cmb_top_small``, the whole controller at the small configuration.
* ``cmb_collar_hist``, one full-size history collar (``cmb_collar_2p`` at the
  default configuration, 2048 x 72) under the engine's port names. It carries
  the engine's functional paths at 480 MHz and is placed sixteen times in the
  block.

The macros hang off the block's ports, so no macro is placed inside either
layout. Both are synthesized against the slow-corner libraries and laid out
by the stock flow for ASAP7 with the slow (``WC``) and fast (``BC``) corners.
Before placement only data pins are timed, because the reset nets are not
buffered until then, and recovery and removal are timed from the clock tree
on. A port-to-port path is given the collar's 625 ps.
``syn/layout_report.py`` reads the flow's reports and fails on an unrouted
net, a router DRC violation, a negative setup or hold slack at either corner,
a port without both a minimum and a maximum delay, or a report or line it
cannot read. Its cell and area counts include the taps and leave out the
fillers.
