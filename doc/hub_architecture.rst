Hub architecture
================

The test-access and repair-data hub has two halves that share only the
clock-crossing bridge and a few synchronized flags. The access half runs on
``tck_i``. It holds the host TAP, the HUBNET data register and the link
network that splices the TAPs behind the link ports into the scan path. The
repair half runs on ``clk_i``. It holds the repair store and the four units
that use it: the fuse controller, the fuse server, the collector and the
register window. The engine bus master carries the collector's reads and the
service processor's pass-through accesses to the engines' memory BIST
slaves.

The hub is a block of its own, ``cmb_hub_top``, with its own file list
(``rtl/cmb_hub_top.f``) and register header (``include/cmb_hub_regs.h``).
``cmb_hub_top_small`` wraps it in the small configuration (two engines, one
child hub, 16 fuse words) for proofs and layout trials. It shares with the
memory BIST the TAP controller, the bridge and the two-flop synchronizer.

::

      host TAP (TCK)                APB4                         fuse array
           |                         |                               |
   +-------v--------+  bridge  +-----v------------+  commands  +------v-------+
   | u_access       |<-------->| u_regs           |----------->| u_fuse       |
   | cmb_tap, SIBs, |          | registers,       |            | load, append,|
   | HUBNET, bridge |          | events, window   |            | read-back,   |
   +---+--------^---+          +--+------------+--+            | VOID, retry  |
       |        | flags           | pass       | window        +------+-------+
   +---v--------+---+          +--v---------+  |                      |
   | u_link         |          | u_apb      |  |   +------------------v--+
   | park, link at  |          | engine bus |  +-->| u_store             |
   | RTI, port TRST,|          | master     |      | arbiter, RAM, DIRTY,|
   | bypass chain   |          +--^------+--+  +-->| HELD, parity        |
   +---+------------+             |      |     |   +----------^----------+
       |                     +----+----+ |     |              |
       v                     |u_collect|-+-----+   +----------+----------+
   MBIST, LBIST and          +---------+ |         | u_serve             |--> engine
   child hub TAPs                        v         | round robin         |    fuse ports
                               engine APB slaves   +---------------------+

Units
-----

.. table::

   ============== ======================= ====================================================
   instance       module                  function
   ============== ======================= ====================================================
   ``u_access``   ``cmb_hub_access``      host TAP (``cmb_tap`` with the hub's IDCODE and the
                                          HUBNET code), HUBNET register (``cmb_hub_net``),
                                          bridge to the register file (``cmb_bridge``)
   ``u_link``     ``cmb_hub_link``        pending and effective links, power-good
                                          synchronizers (``cmb_hub_rsync``), TCK flags, port
                                          TMS and TRST, the TDI to TDO chain
   ``u_store``    ``cmb_hub_store``       arbiter over four users, the store RAM with parity
                                          (``cmb_hub_ram``), DIRTY and HELD flops
   ``u_fuse``     ``cmb_hub_fuse``        load at reset and on RELOAD, PROGRAM with pass-over,
                                          read-back, VOID and retry, ``FUSE_NEXT``
   ``u_serve``    ``cmb_hub_serve``       the engines' fuse ports, round robin, answers
                                          dropped across an engine reset
   ``u_collect``  ``cmb_hub_collect``     period counter, engine and macro cursor, skip
                                          rules, store updates, ``UNREP``
   ``u_apb``      ``cmb_hub_apb``         engine bus master, turns between pass-through and
                                          collector, engine reset checks
   ``u_regs``     ``cmb_hub_regs``        APB slave, bridge target, register file, refusal
                                          rules, commands, events, store window, TAP snapshot
   ============== ======================= ====================================================

The package ``cmb_hub_pkg`` holds the configuration struct with its default
and small values, the record header and its CRC function, the store and
engine bus request and response structs, the collector's engine register
offsets and the register file's input and output structs.

Repair store
------------

The store holds ``24*neng`` words of 34 bits, the repair word and two even
parity bits, in one single-port RAM behind ``cmb_hub_ram``. The wrapper
places ``fakeram7_256x34`` when ``CMB_HUB_FAKERAM`` is defined, as synthesis
does, and otherwise a behavioural array with the macro's read-before-write
behaviour. DIRTY and HELD sit in flops beside the RAM.

The arbiter grants one of four users a cycle: the fuse server (user 0), the
fuse controller (1), the collector (2) and the register window (3). The
server has priority. The other three take turns in round robin, and each of
them counts its waiting cycles. A user that has waited 6 cycles becomes
urgent and is served before the server, so the last of three waiting users
is still granted in its ninth cycle. A user holds its request until the
grant.

An access takes two cycles to answer. Each user's write parity is formed
ahead of the grant. The RAM is read (and written, for a write) in the grant
cycle. In the next cycle the word before the access is checked for parity and
DIRTY is updated, and in the cycle after that the response reaches its user.
Every response carries the word as it stood before the access with its parity
result, a write's included. A write sets DIRTY only when its request asks for
it and the word changed or had a parity error, so the register window's
write and the collector's write need one access each. The HELD bit of a word
read by the server is updated one cycle later than DIRTY. It is set when the
word had a parity error or when a write to the same word was granted in the
cycle after the read, because the engine then holds the word from before the
write, and cleared otherwise.

Fuse controller
---------------

``cmb_hub_fuse`` runs the load and PROGRAM as one state machine, so the two
never overlap.

.. table::

   ================ ================================================================
   state            action
   ================ ================================================================
   ``ST_CLEAR``     writes zero into every store word and clears its flags, one word
                    a grant
   ``ST_LOAD``      reads the fuse words in order with one request outstanding
   ``ST_LOAD_END``  sets ``FUSE_NEXT``, raises LOAD_DONE and ``repair_ready_o``
   ``ST_FIND``      walks the DIRTY bits in store order, one word a cycle
   ``ST_WORD``      reads the store word of the record
   ``ST_HEADER``    builds the header with its CRC
   ``ST_PAIR``      checks for a free pair or raises FUSE_FULL
   ``ST_OP``        waits for the acknowledge of one fuse operation
   ``ST_CHECK``     checks the answer and launches the next operation
   ``ST_CLEAN``     clears the word's DIRTY bit and advances ``FUSE_NEXT``
   ``ST_END``       raises PROG_DONE
   ================ ================================================================

During the load the next read is launched in the cycle of the previous
acknowledge, so the request rises in the cycle after it. The field checks and
the CRC of a pair are computed in the cycle after its repair word arrives and
registered, and a valid record asks the store for one write in the cycle
after that. The
next repair word is read only when no record is still on its way to the
store.

A record attempt is a fixed sequence of fuse operations, each checked in
``ST_CHECK`` before the next is launched.

.. table::

   =============== ============== ===========================================================
   operation       word           next on success, on failure
   =============== ============== ===========================================================
   ``OP_PRE_HDR``  read ``2k``    ``OP_PRE_REP``
   ``OP_PRE_REP``  read ``2k+1``  ``OP_PG_REP`` when both words read zero without error,
                                  otherwise the pair is passed over
   ``OP_PG_REP``   program        ``OP_PG_BODY``, ``OP_PG_VOID``
                   ``2k+1``
   ``OP_PG_BODY``  program ``2k`` ``OP_RB_REP``, ``OP_PG_VOID``
   ``OP_RB_REP``   read ``2k+1``  ``OP_RB_BODY``, ``OP_PG_VOID``
   ``OP_RB_BODY``  read ``2k``    ``OP_PG_MARK``, ``OP_PG_VOID``
   ``OP_PG_MARK``  program ``2k`` ``OP_RB_HDR``, ``OP_PG_VOID``
   ``OP_RB_HDR``   read ``2k``    the DIRTY bit is cleared, ``OP_PG_VOID``
   ``OP_PG_VOID``  program ``2k`` a retry at the next pair, or PROG_FAIL after the second
   =============== ============== ===========================================================

A DIRTY word whose store read shows a parity error is never fused. It raises
PARITY_ERR, stays DIRTY, and the walk goes on with the next DIRTY word. ABORT
is kept until the record in progress, with its retry, has ended, and an ABORT
that comes before the first record ends the command after that record.

Fuse server
-----------

``cmb_hub_serve`` takes a request when its engine is out of reset, the store
is ready and the engine has no earlier request in the server. Each engine's
store address is formed ahead of the pick. The server picks one engine a cycle
in round robin and presents its store read. A pick that is not
granted, because an urgent user goes first, is held and presented again
before any new pick. The answer follows two cycles after the grant. An engine
reset in any cycle from the grant to the answer, or ``repair_ready_o`` low in
that time, marks the request as cut, and a cut request gets no acknowledge.
The store access of a cut request still takes place and updates HELD. A
request for macro 24 or more is answered with ``fuse_err`` in the next cycle
without a store access. Outside an answer the data and error outputs are
low.

Engine bus and collector
------------------------

``cmb_hub_apb`` runs one transfer at a time through the states idle, setup,
access and refuse. Both requesters show their next request, or none, in the
cycle of their ``done``, so one transfer's last access cycle can be followed
directly by the next one's setup. When both wait, the one that did not have
the last transfer goes next. A transfer to an engine in reset gets no select
and enters the refuse state, which answers with an error in the next cycle.
An engine reset during setup or access ends the transfer with an error in
that cycle. The engine checks and selects are decoded for both requesters
before the choice between them, and the engine's answer is taken through the
one-hot select of the transfer.

The register file takes an APB request in its setup phase and hands a
pass-through to the bus in that same cycle, so the bus can be in setup during
the hub's first access cycle. A pass-through to an engine in reset is
answered by the register file in the first access cycle and never reaches the
bus.

``cmb_hub_collect`` walks the engines of the mask with a cursor of engine,
macro and phase (``STATUS``, ``REPAIRm``, ``ORIGINm``). The next bus request
is prepared for both outcomes of the current read and chosen by that outcome
in the cycle of its ``done``, so the reads follow each other with no idle
cycle. The store word of each macro is read beside the bus reads, and the
decision is taken one cycle after both reads and the store read are in. A
macro is written only when ORIGIN shows a field entry (bits 2:0), PENDING is
clear, the word is not HELD and has no parity error, and the repair word
differs. A fuse answer already in flight for the word can set HELD after the
decision, so the write checks HELD again while it waits for its grant and
turns into a read whose answer is dropped when it finds it set. The store's
answer to the collector's own write is passed over. An
engine reset seen in any cycle of an engine's reads, gaps included, cuts the
rest of that engine.

The period counter counts while the store is ready. Its due flag is
registered, and a due collect is armed for one cycle (``C_ARM``), in which
STATUS shows it, before it starts. A command written in the armed cycle takes
its place, and a command or store window write that is running holds it off
until it ends. The counter is loaded with two at every collect start, which
makes up for the due flag and the armed cycle, so a periodic collect starts
``COLLECT_PERIOD`` cycles after the last start at the earliest. A
``COLLECT_PERIOD`` write reaches the collector in the cycle after the register
file takes it and clears the counter and the due flag, but not an arm made in
that cycle or before. An armed collect therefore still starts, unless it gives
way in its armed cycle, after which its due flag is gone.

Registers
---------

``cmb_hub_regs`` serves one access at a time, APB first. The APB request is
registered in its setup phase, so the decode starts from flops, and the
access is copied in every cycle in which the window is free, which keeps the
write rules off the enable of those flops. An access phase without a setup
taken is a transfer that ``rst_ni`` cut, and it is answered with an error and
not carried out. A hub
register access answers in the next cycle. A store window access holds the
access select until the store answers, and a pass-through does not use it, so
the bridge is served while a pass-through waits on the engine bus. An
accepted command counts as running from its write until its unit shows it
busy or done, which closes the gap in which a second command or a window
write could be accepted. The events, ``irq_o`` and ``hub_err_o`` are
registered, and the TAP snapshot word is taken from one cycle of the
registered state.

Scan path and links
-------------------

``cmb_hub_access`` reuses ``cmb_tap`` with the hub's IDCODE and the HUBNET
code and adds two outputs of the TAP state, Run-Test/Idle and
Test-Logic-Reset. ``cmb_hub_net`` holds the LINK register, the two SIBs and
the two segments. The shift order from ``tdi_i`` is the access segment, the
access SIB, the status segment, the status SIB and LINK, whose bit 0 drives
the hub's own TDO. The access segment launches a bridge access at Update-DR
only when its SIB was open before the scan.

``cmb_hub_link`` keeps the pending and effective links in flops on the
falling edge of TCK. The pending links take effect at a falling edge in
Run-Test/Idle, and a port whose power good is low there is refused. A linked
port whose power good is low is parked at the next falling edge in any state,
and its pending bit is cleared unless a link value is written at that edge.
Test-Logic-Reset and ``trst_ni`` clear both sets. The link logic sees a fall
of power good one edge late, so a fall found at an edge raises the event that
the previous edge would have raised: a loss when the port was linked, a
refusal when that edge was in Run-Test/Idle and would have linked it. LINK
leaves out a port whose loss is seen but not yet applied. The path is a chain of
multiplexers with no flop, and ``port_tdi_o[p]`` is the path in front of
port ``p``. A port is in the path and gets TMS only while it is linked and
its power good level is high.

``cmb_hub_rsync`` synchronizes each ``port_ready_i`` with two flops on the
falling edge of TCK that a low input clears at once. The level drives the
port's TMS, bypass and TRST. The link logic reads a second copy that changes
only at falling edges and falls one edge after a low input, so the flops that
act on a loss all see it at the same edge. ``port_trst_no`` is the AND of the
power good level and a host term built from two flops on opposite TCK edges,
which does not glitch.

The TCK flags LINK_LOST and LINK_REFUSED are kept until the capture of the
status segment that shows them. Each loss or refusal also drives a pulse of at
least one TCK period, which crosses into ``clk_i`` through a two-flop
synchronizer, and the top raises the event on its rising edge. A pulse is used
instead of a toggle because a toggle would have to survive ``trst_ni``, and
its reset would read as an event.

Clock domains
-------------

.. table::

   ============================== =================== ==============================================
   signal                         from, to            crossing
   ============================== =================== ==============================================
   bridge request and response    TCK, ``clk_i``      ``cmb_bridge`` handshake with busy bit and
                                                      target-ready wait
   status snapshot                ``clk_i``, TCK      one registered word, taken by the bridge
   ``LINK`` register              TCK, ``clk_i``      rising-edge TCK copy, then ``cmb_sync``, each
                                                      bit alone
   LINK_LOST and LINK_REFUSED     TCK, ``clk_i``      pulse through ``cmb_sync``, rising edge
   events
   ``port_ready_i``               none, TCK fall      ``cmb_hub_rsync``, cleared at once by a low
                                                      input
   ``eng_rst_ni``                 ``clk_i``           sampled as an ordinary input
   ============================== =================== ==============================================

Timing
------

Every path from the APB ports starts from the register file's setup-phase
flops, except the pass-through request, which goes to the engine bus master in
the setup cycle. The engine bus master decodes both requesters before it
chooses, and the collector's due flag is registered, to keep those paths short.
The store forms the write parity ahead of the grant and takes its parity
check and flag update one cycle after the RAM read. The server forms every
engine's store address ahead of its pick, and the collector prepares its next
bus request for both outcomes of the current one, to shorten the paths from
the engine resets and the engine's ready. The header CRC is computed in its
own state of the fuse controller, and the load's record checks have a
pipeline stage of their own before the store write.

The hub is synthesized and laid out with the memory BIST's SDC. The engine
bus and the engine fuse ports meet the memory BIST's APB slave and fuse port,
so each side keeps half the cycle, and the fuse array has the budget of the
memory BIST's fuse box. The crossings between TCK and ``clk_i`` are
constrained as in the memory BIST (Architecture, Timing).

The scan path has no flop in the hub, so each of its legs is timed as a
half-period path from the falling edge of TCK that launches a bit to the
rising edge that samples it, with the figures of the interface (Host TAP and
link ports). The hub's TMS and TRST figure lies earlier than that of a memory
BIST or logic BIST TAP by its forwarding allowance, and its ``tdo_o`` figure
lies later than their TDO figure by its chain allowance. A child hub
therefore takes the place of a TAP on a port of the root without changing the
figures of the TAPs behind it.

A change that the hub's own registers make at ``port_tms_o`` or
``port_trst_no`` is held to the hub's own TMS and TRST figure, because a child
must take it within the same half period. Only the path from ``tms_i`` to
``port_tms_o`` gets the forwarding allowance, through a maximum delay of its
own. The assertion of ``trst_ni`` reaches the port resets through
asynchronous resets and is not timed. Power good is asynchronous, and no path
from it is timed. The layout report gives the worst path of the TDO return,
of the TMS forwarding and of the link outputs that the registers move at both
corners, and fails where one is missing or misses its figure.

The measured figures of synthesis, layout, the TDO return path and the
routed-netlist proof are given in the Measured results section of the README,
each with the make target that measures it.
