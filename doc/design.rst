Bastnasite-NoC Design Guide
===========================

Bastnasite-NoC is a 4x4x4 mesh network for a stack of four identical
hybrid-bonded dies. Each die is a tier of sixteen tiles, and each tile holds
a seven-port wormhole router, an initiator NI (``bn_ni_init``) for the tile's
AXI4 initiator, a target NI (``bn_ni_tgt``) for its SRAM slice, and two
vertical link adapters (``bn_vlink``). The ports, formats, rules and numbers
that verification depends on are given once, in the Bastnasite-NoC Interface
Specification, and this guide does not repeat them. Measured results are in
the README (Measured results), and synthesis and layout in syn/README.rst.

Structure
---------

The network (``bn_noc``) stacks four tiers (``bn_tier``), tier 0 at the
bottom. Each bond carries 16 vertical links each way (``bond_fwd_t``,
``bond_bwd_t``) and the tier status (``bond_tier_t``), and the open bond
ports of the top and bottom tiers are tied to 0.

A tile looks like this:

.. code-block:: text

                   bond up
                      |
               bn_vlink (Up)                 Local input:   REQ VCs <- bn_ni_init
                      |                                     RSP VCs <- bn_ni_tgt
   W ------ bn_router (7 ports) ------ E     Local output:  REQ class -> bn_ni_tgt
          (N and S in the plane)                            RSP class -> bn_ni_init
                      |
               bn_vlink (Down)               bn_ni_init <-> AXI4 initiator (s_*)
                      |                      bn_ni_tgt  <-> AXI4 SRAM slice (m_*)
                  bond down

=============  =============================================================================================
Module         Contents
=============  =============================================================================================
``bn_noc``     Four ``bn_tier`` instances with the bond wired through. The top for ``make synth`` and the
               whole-network tests.
``bn_tier``    One die: sixteen ``bn_tile``, the register block ``bn_csr``, the reset sequencer
               ``bn_rst_seq``, the recovery controller ``bn_recover`` and the edge tie-offs. Flat ports
               only.
``bn_tile``    ``bn_router``, ``bn_ni_init``, ``bn_ni_tgt``, ``bn_pwr`` and two ``bn_vlink``. The block
               taken through ``make pnr``. Coordinates arrive on pins, so all 64 tiles are one module.
``bn_router``  Seven ``bn_inport``, ``bn_route``, ``bn_alloc``, ``bn_xbar_out`` and ``bn_cost``.
``bn_vlink``   Crossing FIFO, gray pointers, credit return and link bring-up for one vertical direction.
=============  =============================================================================================

Units talk through SystemVerilog interfaces with modports (``bn_link_if``
between routers and NIs, ``bn_axi_if`` at the NIs). Every RAM, clock gate,
synchronizer, isolation clamp and cell-built multiplexer is a wrapper under
``rtl/lib``:

================  ===========================================================================================
Wrapper           Behavior
================  ===========================================================================================
``bn_ram_1p``     One port (``en``, ``we``, ``addr``, ``wr_data``, ``rd_data``). A read (``en`` with ``we``
                  low) gives its word on ``rd_data`` in the next cycle, and ``rd_data`` holds it until the
                  next read. Used for the NI staging buffers.
``bn_ram_1r1w``   One write port (``wr_en``, ``wr_addr``, ``wr_data``) and one read port (``rd_en``,
                  ``rd_addr``, ``rd_data``). Read data appear in the cycle after the read and hold until the
                  next read. A written word can be read from the next cycle. What a read of the entry written
                  in the same cycle returns is free (the flop build returns the old word, the macros either),
                  and the bound checker flags it. Used for the input buffers and the NI read-data array.
``bn_clk_gate``   Latch-based clock gate, or the ASAP7 ICG cell when ``BN_ASAP7`` is defined. ``gclk`` runs
                  while ``en`` or ``test_en`` is high.
``bn_late_mux``   Drives ``in1`` while ``sel_early`` and ``sel_late`` are both high, else ``in0``. With
                  ``BN_ASAP7`` it is built from cells (one AND-OR cell a bit, one select gate of each
                  polarity), so logic synthesis cannot fold a late ``sel_late`` into the logic in front of
                  it. Used for the per-VC next state of the input ports, selected by the switch grant.
``bn_sync2``      Two-flop synchronizer with a synchronous reset to ``RESET_VALUE``.
``bn_rst_sync``   Two-flop synchronizer of a reset pin, in ``bn_rst_seq``.
``bn_iso_clamp``  Drives ``CLAMP_VALUE`` while ``iso_en`` is high. With ``ENABLES`` above 1, the bits are split
                  evenly into that many slices from bit 0 up, and each slice follows its own bit of ``iso_en``.
================  ===========================================================================================

Neither RAM wrapper resets its contents, which survive every reset. The
``rst_n`` port of each is the reset of the logic that drives it, and only
its bound checker uses it. Bound checker modules under ``rtl/chk`` carry the
concurrent assertions. Logic that several units share is written once:

========================  ==================================================================================
Module                    Used for
========================  ==================================================================================
``bn_due_count``          The per-VC count of credits owed to a sleeping sender, in ``bn_vlink_rx``,
                          ``bn_ni_init_eject`` and ``bn_ni_tgt_eject``
``bn_sticky_hold``        The ``hold`` answer to a neighbor's ``sleep``, in ``bn_tile`` (one per horizontal
                          port), ``bn_vlink``, ``bn_ni_init`` and ``bn_ni_tgt``
``bn_ni_init_slot_pick``  The lowest free slot and its tag, in ``bn_ni_init_rd`` and ``bn_ni_init_wr``
``bn_ram_macros``         The choice and tiling of ASAP7 macros behind ``bn_ram_1p`` and ``bn_ram_1r1w``,
                          compiled only when ``BN_ASAP7`` is defined
========================  ==================================================================================

Router
------

Pipeline
~~~~~~~~

=====  =====================================================================================================
Stage  Work
=====  =====================================================================================================
LT     Link traversal. The flit is written into its input VC. A head flit's output port is selected here
       from the route fields it carries, and stored with it.
S1     VC and switch allocation. A head flit bids for the switch speculatively while its VC allocation is in
       progress. In the same cycle a route unit per input port computes the next router's admissible set and
       pick for a head that arrived in the previous cycle.
S2     VC storage read (address fixed at the end of S1), crossbar, header rewrite with the next router's
       route fields, and the output register.
=====  =====================================================================================================

A horizontal hop takes three cycles. Selection sits in LT and the next-hop
route in the cycle after LT, so S1 is allocation only and S2 is read,
crossbar and header mux.

Input buffers
~~~~~~~~~~~~~

========================  ============  =====  ============================================
Input port                Depth per VC  VCs    Storage
========================  ============  =====  ============================================
East, West, North, South  5             4      1R1W array, 20 entries, register-file macros
Up, Down                  8             4      1R1W array, 32 entries, register-file macros
Local                     5             2 + 2  Two 1R1W arrays of 10 entries, flops
========================  ============  =====  ============================================

The Local port has two halves. ``bn_ni_init`` writes the request VCs over its
own link and ``bn_ni_tgt`` writes the response VCs over another, each with its
own credits, and the port presents one flit a cycle to the crossbar.

Every array sits behind ``bn_ram_1r1w``. In the ASAP7 build an array of
more than 4,096 bits maps to register-file macros, in whichever of the
32x46, 64x64 and 128x64 shapes tiles it in the least area, and a smaller
array stays in flops. The NI arrays follow the same rule.

A horizontal input writes a link flit into its macros straight from
``link_flit_i``, so layout adds hold delay at the write pins (syn/README.rst,
section Layout). A vertical input's link flit is the bond entry that
``bn_vlink`` reads, which settles late in the cycle and leaves no room for
that delay. The vertical input (``CREDIT_REG`` 0) therefore lands every flit
in flops at LT and writes the array from them in the next cycle. A flit that
wins S1 in the cycle after it landed is read from a copy of the landing
flops, so the hop and the credit loop keep their length.

The output port chosen at LT, and the next router's route fields computed
in the cycle after LT, are stored per buffer slot beside the flit rather
than per VC. Because output VC reuse is not atomic, one input VC can hold the
tail of one packet and the head of the next, and a per-VC register would be
overwritten by the second head while the first packet still drains.

A credit is returned when a flit wins S1 for good, not on a failed
speculation. It is registered, crosses the link in one cycle, and is added by
the sender without a further register, so the horizontal credit loop is five
cycles and five flits per VC keep a link busy.

Allocation
~~~~~~~~~~

``bn_alloc`` is separable and input first, with round-robin arbiters at both
levels. A VC bids only when its flit can move (a body flit with a credit, or
a head whose output has a free VC of its kind with a credit), so a request
head stuck on VC allocation cannot starve the response half of the Local
port. Non-speculative requests beat speculative ones. Requests and responses
have separate VC allocators, and a packet only ever takes a VC of its own
kind (REQ0 for writes, REQ1 for reads, RSP0 or RSP1 for responses).

Routing
~~~~~~~

``bn_route`` is one combinational function used by every input port for the
next hop and by both NIs for the first hop. It returns the admissible set and
the fixed pick for a packet entering a router. Write requests and all XYZ
traffic take the pick. Reads and responses select at LT among the admissible
ports by credits (buffer-level selection) or by the rank table of
``bn_cost`` and the sleep flags (cost selection). The rules are in the
Interface Specification, section Routing.

Timing
~~~~~~

S1 is the critical stage of the router. Its paths start at the input VC
state and the output credit counters, pass both allocator levels, and end in
the output VC state, the credit counters, the S2 registers and the read
enables of the input arrays. Every arbiter orders its requesters from its
registered pointer alone, so a request passes one AND plane, and a grant is
one-hot or zero, so the winner's fields are picked with AND-OR muxes. The
output VC state and credits, which arrive last, enter allocation through an
AND-OR on the decoded route of each input VC. The routed-flit count is
taken from the grants and registered before it is used.

The tile is laid out unit by unit, so a path between units starts at a flop
of the sending unit or ends at flops of the receiving unit, with at most an
isolation clamp or a strap mask between them. Every bit of a horizontal link
and of the bond leaves a flop, or a clamp after a flop. The one exception is
the entry of the crossing FIFO, which the far tier's read pointer selects
(section Vertical links). ``make elab`` checks this at the unit ports
(``scripts/elab_rules.tcl``). The bond ``sleep`` passes ``bn_vlink`` from
its own flop in ``bn_pwr``, so it is checked at the tile outputs only. The router keeps these rules as follows:

* ``bn_cost`` hands its whole rank table and a registered copy of the sleep
  flags to every input port, which looks up its heads' destinations itself.
* ``wake_o`` of an input port is a flop loaded at LT. ``bn_router`` ORs
  these flags for each output, and it masks the cost entry with the
  output's closed flag. It registers both toward each horizontal neighbor,
  and the vertical link registers its own copies.
* ``bn_router`` masks the owed credits of an input port (``owed_o``) with
  the restart flags of senders that are down, so ``restart_i`` reaches no
  output of the port.
* Every output is registered, Up and Down too, and ``bn_vlink`` writes its
  crossing FIFO from the output register.

The vertical credit return is the one path that runs through a unit in the
cycle it arrives, because a vertical output may spend a credit in the cycle
it reaches the router and a vertical input (``CREDIT_REG`` 0) leaves the
lending to ``bn_vlink``. It starts at flops of the sender side of
``bn_vlink`` (its synchronized gray count, its delivered and refund counts,
the sign of its owe count and its copy of the router domain reset), passes
the strap mask, enters ``bn_alloc`` on a port of its own
(``out_credit_new_i``), where it is ORed with the credit flag of
``bn_xbar_out``, and crosses both allocator levels. The allocator adds the
slot that the S1 grant frees to the vertical input's owed flags
(``FREE_RETURN``, ``in_owed_i`` to ``in_credit_o``). The path then passes
the isolation clamp and ends in the last gates of the receiver side of
``bn_vlink`` before its gray credit count. The port budgets give the through
path from ``out_credit_new_i`` to ``in_credit_o`` to ``bn_alloc`` alone.

The tier straps (``up_absent_i``, ``down_absent_i``) mask the vertical
outputs' credit and ready. They change only while the tile is in reset, so
the constraints time them as false paths (syn/README.rst, section
Constraints).

Cost network
------------

``bn_cost`` holds the router's cost-to-go table V (64 entries of 8 bits), a
copy of each of the six neighbors' tables, the value last sent for every
entry and a rank table of 64 entries of 6 bits. All of them are flops,
because every input port reads the whole rank table and the copies are
written by six links at once. Each table is a ``bn_cost_array``, which
clocks a group of eight entries only in a cycle that writes one of them. The
rules it implements are in the Interface Specification, section Cost network.

Work is driven by four 64-bit masks: dirty (due for recomputation), send
(due for sending), held (changed by less than the hysteresis) and resend
(left over from a link bring-up). Each of the two pipelines takes one entry
a cycle from its masks with a round-robin pick (``bn_cost_pick``), a
log-deep priority encoder over flops, so no table is ever searched.

=====  =====================================================================================================
Stage  Work
=====  =====================================================================================================
RX     Register the entry from each link. In the next cycle write the copy and mark the destination dirty
       when the link lies toward it.
S0     Pick a dirty entry and clear its bit. A mark in the same cycle wins, so a change that lands during
       recomputation is redone.
S1     Read the three minimal-axis copies at the entry and the legal set for a packet entering from Local
       (``bn_route``).
S2     Least legal copy, the three pairwise axis compares, write the rank table.
S3     Add the count and 1, saturate at 254 (0 for the router itself), write V.
S4     Compare with the value last sent and set the send or held bit.
T0     Pick from send, resend, and held once recomputation is quiet. Clear the picked bits.
T1     Read V into the ``cost_o`` register and record it as last sent.
=====  =====================================================================================================

The 6-way minimum is split over S1 and S2 (one copy per axis, then a 3-way
minimum), and the saturating add has S3 to itself, so no stage chains the
minimum, the add and a compare. Two hazards are handled by order rather than
stalls. When T0 picks an entry in the cycle S4 judges it, the pick wins,
because T1 reads V a cycle later and already finds the value S3 wrote. When
T1 records an entry in the cycle S4 judges it, S4 compares against the value
T1 is recording.

A change of the count or of the mode marks every entry dirty, so under
steady load every entry is recomputed every 64 cycles and sent only when it
moves by the hysteresis. The rank table holds the three axis compares of
each destination, and the input port applies the no-direction rule and the
sleep flags when it looks an entry up. The router decodes the sleep flags
from the far flags and its own wake requests, and ``bn_cost`` registers
them before it hands them on, so selection sees a change one cycle later.

Ports
~~~~~

===============================================  =========  ==================================================================
Port                                             Direction  Use
===============================================  =========  ==================================================================
``MESH_X``, ``MESH_Y``, ``MESH_Z``               parameter  Mesh size, used for the edge and the hop-count reset values
``clk``, ``rst_n``                               input      Router clock and synchronous reset
``node_i`` (``node_t``)                          input      Own coordinates, stable while out of reset
``mode_i`` (``route_mode_e``)                    input      Routing mode, which sets the legal next hops of V
``decay_shift_i`` [3:0]                          input      ``COST_DECAY_SHIFT``
``clamp_i`` [7:0]                                input      ``COST_CLAMP``
``hyst_i`` [7:0]                                 input      ``COST_HYST``
``routed_i`` [``ROUTED_W``-1:0]                  input      Flits routed by the crossbar in the previous cycle (``routed_o``
                                                            of ``bn_router``, which is registered)
``link_up_i`` (``port_mask_t``)                  input      Bit ``p`` is 1 while the link toward neighbor ``p`` is up in both
                                                            directions. A rising edge is a bring-up. Bit 0 is unused.
``asleep_i`` (``port_mask_t``)                   input      Bit ``p`` is 1 while neighbor ``p`` is asleep and not being woken.
                                                            The router drives it from the neighbor's ``sleep`` and link state,
                                                            cleared while it drives ``wake`` toward that neighbor. Bit 0 is
                                                            unused.
``cost_i`` (``cost_msg_t`` [``NUM_PORTS``-1:0])  input      Entry arriving from neighbor ``p`` in this cycle. Bit 0 is unused.
``cost_o`` (``cost_msg_t``)                      output     Entry sent to all six neighbors in this cycle, from a register
``rank_o`` (``rank_t`` [``NUM_NODES``-1:0])      output     Rank table, entry ``d`` for destination ``d``, from flops
``asleep_o`` (``port_mask_t``)                   output     ``asleep_i`` of the previous cycle, from flops. Bit 0 is 0.
``idle_o``                                       output     Nothing dirty, nothing held back, nothing to resend, the pipeline
                                                            empty and the routed-flit count at zero
===============================================  =========  ==================================================================

An entry on ``cost_i`` is written into the copy one cycle after it arrives,
and a rank written by S2 appears on ``rank_o`` in the next cycle. A rising
edge of ``link_up_i`` sets the resend mask in the next cycle. An entry
appears on a horizontal link one cycle after it leaves ``cost_o``.

Vertical links
--------------

A vertical link joins a tile's Up port to the Down port of the tile above.
The sender keeps the crossing FIFO (eight entries of ``vlink_entry_t``, in
flops on its own clock) and writes it from the router's output register.
The gray-coded write pointer advances a cycle earlier, on the edge where the
flit enters the output register, decided from the S2 valid and VC of
``bn_xbar_out`` and the link's own state. A cost entry claims its slot in
the cycle it arrives and is written from a register in the next. A claimed
slot is always written, also across a link-down, so the pointer never names
an entry that was not stored. The write pointer reaches the far receiver
through a two-flop synchronizer, and the receiver's read pointer crosses
back and selects the entry. Credits return as per-VC gray counts that the
sender synchronizes and compares with its own count.

The far receiver reads an entry at least 1 + *p* cycles after its pointer
changed, so the entry has been stable for at least one full cycle before
the far end captures it. The bond entry path must therefore be a path of at
least one cycle between the two tier clocks, which the constraints keep
(syn/README.rst, section Constraints). Every other bond bit leaves a flop of
the link: the pointers and credit counts, ``alive``, the wake, which is
stretched to three cycles so that the far clock samples it at any phase,
the ``hold`` answer and ``sleep``, which leaves the link's own copy of the
router's ``sleep`` flop in ``bn_pwr`` (``vlink_sleep_o``).

Both tiers run at one frequency, so any phase and slow drift are
tolerated, and the hop inside the link is designed for 5 cycles or fewer.
The only clock crossings in the design are these FIFOs, the ``bond_tier_t``
status and the reset synchronizers. A cost-only entry takes a FIFO slot
without a credit, but the FIFO is written and read at most once a cycle.
The link pair proofs find at most 6 entries occupied as the sender sees it
(Verification Plan, section FIFO occupancy). The FIFO keeps eight, because
those proofs do not cover a session brought up again after a far reset or a
sleep.

A flit's credit comes back around this loop:

=================================================  =======
Step                                               Cycles
=================================================  =======
Sender S1 and S2, then the write pointer advance   2
Write pointer through the receiver's synchronizer  1 + *p*
Receiver LT and S1, where the freed slot is lent   2
Credit count through the sender's synchronizer     2 − *p*
=================================================  =======

Here *p* is the part of a cycle by which the receiving clock lags the
sending one (0 < *p* < 1). The loop is 7 cycles at every such phase. At
exact alignment the receiver's synchronizer misses the edge on which the
write pointer changes, the pointer takes 2 cycles to cross and the loop
takes 8. The eight flits per VC cover the loop at every phase.

Link sessions
~~~~~~~~~~~~~

``bn_vlink`` hides link sessions from the router. Toward the router it is a
receiver and sender that are up whenever the tier is out of link reset, so
the router's credit counters never restart on a link reset. The link
reconciles them instead:

* The sender side tracks the credits the router holds. While the link is
  down it drops the router's flits, and the rest of any packet the session
  end cut, and hands their credits straight back. The first credits of a
  new session only back what the router already holds.
* The receiver side counts the router input slots it holds and lends them
  across the bond. A VC with a cut packet lends nothing until its poisoned
  tail has been placed. If that tail keeps losing the router input to bond
  flits, the receiver stops lending on every VC for a while.
* Bring-up waits until the router input has advertised its full depth after
  a core reset, so credits the far router kept are backed by real slots.

Each ``bn_vlink`` gets the link reset, which drops ``alive`` and stops FIFO
writes at the next edge, and the core reset ``RST_LEAD`` cycles later. The
bond pointers and credit counts are cleared one edge after the core reset,
so that ``alive`` has fallen first even when a power-on reset starts both
resets together. A link-down seen from the far end follows the same order,
with a small counter that delays the clearing of the pointers and counters
and then the return of ``alive``. A pointer change and a link-down therefore
never cross in different synchronizers and push a stale flit into the
running tier.

A router that powers off ends the bond session one cycle after
``links_on_o`` falls, because the link registers its copy (``vlink_on_o``)
once more. While the router domain is in reset, the link moves its count of
the router's credits to a refund count and pays it back one credit a cycle
once the router is out of reset.

An all-zero bond is taken as the stack end only after a wait far longer
than any reset, because a far tier in reset reads the same. A vertical link
counts as idle only once it is up, unless it faces the stack end or the session is
down while the far router reads ``sleep`` = 1. The link clears its pointers
for about 12 cycles after the far router powers off, and a neighbor that
counted this as work would abort its own drain, so the router counts its Up
and Down credits toward idle only while the bond session is up.

Network interfaces
------------------

Initiator NI
~~~~~~~~~~~~

``bn_ni_init`` decodes the address, reserves a slot, packetizes and injects.
It has 32 read slots, each with eight beats of read-data storage (a 256 x
256-bit 1R1W array), and 32 write slots. A request is issued only once a
slot of its kind is free, so the response class always drains. A write
packet is injected once its burst is complete in a staging buffer of two
bursts. Addresses outside the map and bursts longer than eight beats are
answered by the NI itself.

The slots of one ID and direction form a release list, kept in flops as a
tail pointer and a non-empty flag per ID and a next pointer and a first
flag per slot. The list works as a three-step pipeline:

1. Allocate (the cycle of the AR or AW handshake). The lowest free slot is
   linked behind the ID's tail, or becomes head and tail of an empty list.
2. Pick. Among the IDs whose head slot has its response complete, an arbiter
   chooses one and moves its head slot into the release stage.
3. Release. The response is returned on B (or its last R beat is sent), the
   slot is freed, and the head advances to the slot's next pointer, or the
   list empties when the slot was the tail.

The pipeline has exactly one stall and one bypass:

* Stall: an ID whose head is in the release stage is not picked again in
  that cycle, because its head pointer only moves at release.
* Bypass: when the released slot is the tail and a slot of the same ID is
  allocated in the same cycle, the new slot becomes the head (the list never
  empties), and it is not linked behind the freed slot.

A slot freed at release can be allocated again from the next cycle. The
cycle model of this pipeline checks that the list never loses or repeats a
slot and releases every ID in order (Protocol Models). A response from the
network is accepted only when its slot holds an injected transaction of the
same tag and epoch, and anything else is counted as stale and discarded.

R beats leave through one arbiter over the head slots of all IDs. It stays
with a burst while that burst's beats are present, so bursts of different
IDs interleave only while one waits for data from the network. A beat that
the NI answers itself (an error, or the remainder of a cut or aborted read)
reads no storage and carries RDATA 0.

On the rising edge of ``recover_i`` the NI advances its epoch and marks every
injected, unfinished slot as aborted. The register that finds the edge reads
1 from the first cycle of the core reset, the value that ``bn_recover`` takes
in its own reset, so the end of a reset is never taken for an edge. A tier
reset by ``rst_n`` sees its edge in the link reset's lead, so a request
accepted in the first cycle after reset keeps its slot and completes after
recovery. A read that was aborted may still return the beats it has
received, and its remaining beats wait as SLVERR until recovery ends.
Requests held behind the injection hold do not keep the NI from reporting
idle, because they enter the network only after the hold, with the epoch
and mode of that time.

Target NI
~~~~~~~~~

``bn_ni_tgt`` is an AXI4 manager toward the slice. It issues AW when a write
packet's head arrives and W beats as its data flits arrive, on independent
channels, so a slice that waits for WVALID before AWREADY cannot hang it. AR
is issued from each read request. The NI uses one AXI ID toward the slice, so
the slice answers in order and the NI keeps its request context in in-order
queues. A read response is injected once its whole burst is in a staging
buffer of two bursts, which keeps a nine-flit packet from holding VCs across
the mesh while the slice pauses. A write whose packet ends in a poisoned tail
is finished toward the slice with empty beats, and its B carries whatever the
slice answers.

Each response packet goes on the response VC with more free credits, and
the NI alternates between RSP0 and RSP1 when they are equal. Once a response
packet is open, the NI sends its
next flit in the cycle after every cycle in which it holds the credit. The
NI reports idle only when every credit has come home in both directions: its
own ejection buffers have advertised their full depth to the router and it
holds every credit for the router's Local input.

Clocks and resets
-----------------

Each tier has one clock for all its logic. Tier clocks have one frequency
and any phase.

``por_n`` and ``rst_n`` each pass through a two-flop synchronizer
(``bn_rst_sync``) with no asynchronous clear, and are joined only behind
the synchronizers. Nothing else in the tier sees the pins, so every flop
behind them changes at a clock edge and the sequencer's state, its reset
flops and the port-close flops all take a fall at the same edge. The
sequencer (``bn_rst_seq``) drives the link reset at the edge after the
synchronized fall and the core reset ``RST_LEAD`` (8) cycles later, and
releases both together. The link reset lasts at least 2 x ``RST_LEAD``
cycles whatever the pulse length, so a reset of one tier is seen by every
other tier before the reset tier comes out. A lone power-on reset takes the
same lead as ``rst_n``. Its reset of the sticky registers falls with the
core reset, because the routing mode is one of them and the routers still
run in the lead. The sequencer also drives the next values of the link and
core resets (``rst_link_next_n``, ``rst_next_n``), the D inputs of its
reset flops.

Control flops are reset synchronously, and no flop has an asynchronous
clear. A reset reaches a flop only at its reset. No unit output and no path
between units passes an AND with a reset, and a signal whose flops are
already held in reset is not gated with it again. A port that must be
closed from the first cycle of a reset cannot use a flop on that reset,
because such a flop still shows its old value in that cycle. It is closed instead by a small local flop loaded from the
sequencer's next value, which falls at the same edge as the reset and keeps
the late, high-fanout reset net off the port outputs. These flops, and the
few others that follow a next value, are the exceptions to the rule:

========================  ===============================================================  ========================
Unit                      Flops                                                            Loaded from
========================  ===============================================================  ========================
``bn_ni_init``            A port-open flop in the read and in the write side, which gates  ``rst_next_n``
                          ``arready``, ``awready`` and ``wready``
``bn_ni_init``            The R and B valid registers and the register that finds the      ``rst_next_n`` and
                          recovery edge                                                    ``rst_n``
``bn_ni_tgt``             The AW, W and AR valid registers, and ``run``, which gates       ``rst_next_n`` and
                          ``bready``, ``rready`` and the link ``ready``                    ``rst_n``
``bn_tile``, ``bn_csr``   ``port_open_q`` and ``open_q``, which close the tile's AXI       ``port_open_next``
                          ports and the APB port
``bn_vlink``              ``router_live``, which closes the credit toward the router       ``router_rst_n_next_o``
Any unit                  A clock-gate enable with ``!rst_n``, only where a                The unit's reset
                          synchronously reset flop behind the gate needs its clock
========================  ===============================================================  ========================

The NIs close their AXI ports from the first cycle of the core reset. The
port-open flops follow ``rst_next_n`` alone, so the initiator port can take
a request in the first cycle after reset, while the valid registers and
``run`` stay low in that cycle. ``bn_tier`` forms ``port_open_next`` from
``rst_link_next_n`` and ``rst_next_n``, so the tile's AXI ports and the APB
port close from the first cycle of the link reset. In ``bn_csr`` the flop
forces PSLVERR and gates the mode adoption and default. ``router_live``
closes the credit toward the router from the first cycle of the router
domain reset. The bond ``sleep`` leaves a copy of the ``sleep_o`` flop in
``bn_pwr``, so it keeps the timing of ``sleep_o``.

The flops loaded from a next value follow it in every cycle, reset
included, so they need no reset of their own. ``make elab`` checks that no
reset input reaches an output of a tile unit or of ``bn_tile`` without
passing a flop (``scripts/elab_rules.tcl``). Because the link reset reaches
the vertical link only at its session flops, ``alive``, the session flag and
``ready`` toward the router fall at the edge after it is asserted.

``bn_recover`` puts the tier into recovery after its own reset and whenever
it sees another tier's reset over the bond, whose status (``bond_tier_t``)
carries reset, busy and running flags merged along the stack. It holds
injection at every initiator NI until the whole network has been quiet for
sixteen cycles, then lets the NIs answer their aborted transactions with
SLVERR. The rules are in the Interface Specification, section Resets. A
tier's ``rst_n`` must also reset the initiators and slices attached to it,
because a slice that kept an answer pending across the reset would hand an
old response to the NI, which would pair it with a new request.

Power
-----

Each tile has an always-on domain and a router domain, which is
``bn_router`` alone. The router clock passes through one ``bn_clk_gate``
driven by ``bn_pwr``, the router reset is the AND of ``rst_n`` and
``router_rst_n_o``, and every output of the router passes through
``bn_iso_clamp`` (in ``bn_link_iso`` for the interface links), so a
powered-down router reads as idle and drained. Configuration lives in the
tier's register block. The vertical links are never powered down. Their data
path has its own clock gate and their link state stays clocked.

The power flags (``alive``, ``sleep``, ``ready`` and ``hold``) never come
from the router domain. ``bn_tile`` drives them from ``bn_pwr`` and its own
flops after the clamps, so the one isolated cycle of an aborted commit does
not drop a link.

Clock enables
~~~~~~~~~~~~~

Inside the router every group of flops that moves together has its own
``bn_clk_gate``. An enable in the input ports and the output stage is
decoded from flops of its own unit, because a grant or a credit settles too
late in the cycle to reach a clock gate, and it acts only as data and
enables behind the gate. The one exception is a link flit written into a
horizontal or Local input array, which opens that array's gate in its own
cycle.

=============================================================  ==============================================================================
Group                                                          Clocked while
=============================================================  ==============================================================================
Input VC pointers, count, owed credits and front flit, per VC  A slot is neither held nor owed (so a flit can arrive), a flit is held, a
                                                               credit is owed to a sender seen up in the last cycle, a credit is on its way,
                                                               or credits are due to a sleeping sender
Input slot head, tail and output, per half                     A slot of the half is neither held nor owed
Input slot next-hop route fields                               A next-hop route is stored
Lookahead registers and wake flags                             A slot is neither held nor owed, or a route is being computed
Landing flops of a vertical input                              A flit arrives, or one landed in the last cycle
Copy of the landing flops                                      A flit landed in the last cycle
Input storage array, per half                                  The half holds a flit, one cycle after a read, and on a write (an arriving
                                                               flit, or a landed one on a vertical input)
S2 registers of an input                                       The input holds a flit or has one in S2
Output VC state and credit counters                            Not gated, because an allocation or a receiver's first credit can come in any
                                                               cycle (168 flops, with the registered nonzero flag of every count)
Crossbar select, per output                                    The output holds a credit or has a flit in S2, and always on Up and Down,
                                                               which can spend a credit in the cycle it arrives
Output register, per output                                    A flit is in S2 or in the register
VC ownership in the allocator, per input                       The input has a flit waiting
Round-robin pointer, per arbiter                               A flit waits for the arbiter's output (or, at an input arbiter, at its input)
Cost tables and copies, per eight entries                      One of the eight entries is written
Sleep flags of the cost unit                                   A flag changes
Vertical link data path                                        The router clock runs for the whole step (``router_en_o`` of ``bn_pwr``) or
                                                               the link has work
=============================================================  ==============================================================================

Power sequence
~~~~~~~~~~~~~~

``bn_pwr`` runs one sequence per tile, and reports each step as a
``PWR_STATE``. ``sleep_o`` is a flop of its own, outside the step, because
it outlives an abort. Every other output that follows the step is a flop
loaded from the next step, so the sequence takes no extra cycle.
``bn_tile`` forms the router clock enable as ``router_en_o``, or
``arrive_en_o`` with an arrival or a flag change, because an arriving flit
must turn the clock on in its own cycle.

That enable settles late in the cycle, so the data path clock gate of each
vertical link takes ``router_en_o`` alone and adds the link's own work. A
stopped router that is clocked for an arrival or a flag change is idle, so
it hands the link no flit, cost entry or credit in that cycle. Whatever the
arrival starts reaches the link a cycle or more later, when the router is
back in ACTIVE. The tile checker asserts that a router offer to a vertical
link always finds both clocks running or both stopped.

============  ===========  ===============================================================================
Step          Reported     Router domain and exit
============  ===========  ===============================================================================
ACTIVE        Active       Clocked. To GATED at the ``GATE_THRESHOLD``-th idle cycle, or to DRAIN at the
                           ``OFF_THRESHOLD``-th when that comes first and the drain may start
GATED         Clock-gated  Clock stopped, enabled in any cycle with an arrival or a flag change. Back to
                           ACTIVE on any wake, arrival or loss of idle. To DRAIN at the
                           ``OFF_THRESHOLD``-th idle cycle once ``sleep_o`` is low and every hold reads 0
DRAIN         Clock-gated  ``sleep_o`` raised on entry. Back to ACTIVE (abort) as from GATED. To ISOLATE
                           in a cycle with every hold at 1, the tile idle, no wake and no arrival (the
                           commit)
ISOLATE       Off          Clamps on and clock stopped for one cycle. Back to ACTIVE on a wake
OFF_REQ, OFF  Off          ``pctl_off_req`` high and ``links_on_o`` low. The router domain is held in
                           reset as the simulation model of lost power. A wake seen in OFF_REQ is kept
POWER_UP      Waking       ``pctl_off_req`` low until ``pctl_off_ack`` falls
RESET         Waking       Router domain reset for 8 cycles with the clock running and the clamps on.
                           Every reset is a cold one: inputs owe their whole depth and output credit
                           counters start at zero
WAKE          Waking       Clamps off and ``links_on_o`` high. To ACTIVE once ``sleep_o`` is low and every
                           link toward a neighbor that reads ``sleep`` = 0 is up
============  ===========  ===============================================================================

``sleep_o`` resets to 1, rises on entry to DRAIN and falls in ACTIVE,
GATED or WAKE in a cycle in which every hold reads 1. Every tile reset
starts the sequence at POWER_UP with ``pctl_off_req`` low, so a reset that
finds the router powered down waits for power before the router domain
reset.

Neighbor side
~~~~~~~~~~~~~

``bn_tile`` registers the horizontal neighbors' ``alive``, ``sleep``,
``ready`` and ``hold`` where they enter the tile, and the vertical links
pass the far ``sleep`` and ``hold`` through two-flop synchronizers. A router
output is closed while its link is down, the neighbor asks to sleep, or its
own ``hold`` toward that neighbor still reads 1. A closed output allocates
no new VC and sends no cost entry, and a head flit that waits for it drives
``wake``. A packet that already holds its VC finishes. The tile answers
each horizontal neighbor with a ``hold`` flop that rises one cycle after the
neighbor's ``sleep`` was seen with the output drained (no VC allocated,
nothing in S2 or the output register) and no credit sent toward it. The
vertical link answers once its crossing FIFO is empty as the sender sees
it, and each NI answers for its own injection and credits.

A router input advertises credits only while its sender is alive and not
asleep, and reloads its owed count to the full depth while the sender is
not alive. While the sender is alive and asleep it still returns the credit
of each flit the sender put into it, counted per VC (the due count), so a
router that aborts a drain and keeps ``sleep`` high can finish its packets.
The vertical link receiver and both NIs keep the same count in a
``bn_due_count``. The input port keeps its own copy of that counter, because
the late S1 grant must only select between next values that are already
settled. Every ``hold`` stays 1 until the neighbor's ``sleep`` falls.

An output clears its credit counter while its receiver is not ready, except
on Up and Down (section Link sessions). The tile clocks a stopped router for
one cycle after any flag change it must see, without touching the idle
count.

Wake path
~~~~~~~~~

A head flit written at LT raises ``wake`` toward a horizontal neighbor two
cycles later, one cycle before the flit reaches the next router. Toward a
vertical link the flag rises in the cycle after LT and the link registers
and stretches it. A head that waits for a closed output keeps ``wake``
high. The initiator NI wakes the router while a request waits at its AXI
port or in its queues (unless injection is held), and the target NI while a
slice response is waiting. ``bn_pwr`` also counts any flit, cost
entry or credit reaching the router as an arrival, turns the clock on for
that cycle, and returns to ACTIVE.

Power controller ports
~~~~~~~~~~~~~~~~~~~~~~

.. table:: ``bn_pwr`` ports

   ==========================  ====  ================  ============================================================================
   Port                        Dir   Width             Meaning
   ==========================  ====  ================  ============================================================================
   ``clk``, ``rst_n``          in    1                 Tier clock (ungated) and the tile's core reset
   ``gate_threshold_i``        in    16                ``GATE_THRESHOLD``; 0 disables clock gating
   ``off_threshold_i``         in    24                ``OFF_THRESHOLD``; 0 disables power-off
   ``idle_i``                  in    1                 The tile is idle (router, both NIs, both vertical links)
   ``arrive_i``                in    1                 A flit, a cost entry or a credit reaches the router in this cycle
   ``wake_i``                  in    1                 Lookahead wake from a neighbor link or either NI
   ``router_up_i``             in    1                 The router domain is out of reset and every link toward an awake neighbor is
                                                       up
   ``hold_all_i``              in    1                 Every neighbor and both NIs answer ``hold`` = 1
   ``hold_none_i``             in    1                 No neighbor and neither NI answers ``hold`` = 1
   ``router_en_o``             out   1                 The router clock runs for the whole step (ACTIVE, RESET and WAKE)
   ``arrive_en_o``             out   1                 The step is GATED or DRAIN, so an arrival or a change of a neighbor flag the
                                                       router reads enables the clock in its own cycle, without restarting the idle
                                                       count
   ``router_rst_n_o``          out   1                 Router domain reset for power-up (active low, a flop that reads 0 in
                                                       ``rst_n``). ``bn_tile`` ANDs it with ``rst_n`` for the router.
   ``router_rst_n_next_o``     out   1                 Router domain reset of the next step (active low, not registered), decoded
                                                       from the step, the reset count and ``pctl_off_ack_i``, which each vertical
                                                       link registers as its own copy of ``router_rst_n_o``
   ``iso_o``                   out   1                 Isolation of the router domain edges that have no copy of their own (the NI
                                                       and vertical link credits toward the router and the status)
   ``iso_copy_o``              out   ``ISO_COPIES``    Copies of ``iso_o`` (196 in the tile). Each horizontal forward half gets 32
                                                       copies, one for each slice of at most 10 bits of its clamps, and each
                                                       horizontal backward half gets one. The Up and Down outputs and each NI
                                                       output get 16, one for each slice of at most 20 bits. Every link output
                                                       leaves a flop and its clamp
   ``sleep_o``                 out   1                 ``sleep`` toward both NIs
   ``sleep_copy_o``            out   ``SLEEP_COPIES``  Copies of ``sleep_o`` (4 in the tile), one for each horizontal link
   ``vlink_sleep_o``           out   ``VLINK_COPIES``  Copies of ``sleep_o``, one for the bond of each vertical link
   ``links_on_o``              out   1                 Link flag for the tile's own idle and Off terms
   ``links_on_copy_o``         out   ``LINK_COPIES``   Copies of ``links_on_o`` (5 in the tile) for ``alive`` and ``ready``, one for
                                                       each horizontal link and one for both NI links
   ``vlink_on_o``              out   ``VLINK_COPIES``  Copies of ``links_on_o``, one for each vertical link session
   ``state_o``                 out   2                 ``pwr_state_e`` for ``PWR_STATE``
   ``pctl_off_req_o``          out   1                 Four-phase request to the tile power controller
   ``pctl_off_ack_i``          in    1                 Power controller acknowledge
   ==========================  ====  ================  ============================================================================

Register block
--------------

``bn_csr`` is the tier's APB4 subordinate. It sits in the always-on domain
and holds the only copy of the configuration, which it drives to every tile
on ``cfg_o``, so a router that wakes from Off routes in the current mode at
once. Every transfer completes in its access phase. The register map and the
access rules are in the Interface Specification, section Registers.

Nothing from the tiles reaches ``prdata`` in the cycle it arrives, because
the status and the counter increments are registered. ``cfg_o`` leaves from
flops, except that ``inject_hold`` is the OR of ``HOLD.INJECT`` and the mode
agreement, which ``bn_recover`` registers from the next modes so that it
changes at the same edge as the modes it compares. The read path from
``paddr`` to ``prdata`` is combinational, because a transfer has no wait
state. ``include/bn_noc_regs.h`` gives the map to software, and ``make
lint`` checks it against ``bn_csr`` (``scripts/regs_check.sh``).

.. table:: ``bn_csr`` ports

   ========================================  ====  =========================  ================================================================
   Port                                      Dir   Type                       Description
   ========================================  ====  =========================  ================================================================
   ``clk``                                   in    1                          Tier clock
   ``por_n``                                 in    1                          Synchronized power-on reset, resets the sticky registers
   ``rst_n``                                 in    1                          Tier link reset (it covers the core reset). Resets ``HOLD``, the
                                                                              counters and the status.
   ``port_open_next_i``                      in    1                          Next value of the port-open condition, loaded into the flop that
                                                                              closes the APB port
   ``tier_id``                               in    ``coord_t``                Tier strap, read back in ``GEOMETRY``
   ``apb``                                         ``bn_apb_if.subordinate``  Register port, wired to the tier's flat APB pins
   ``cfg_o``                                 out   ``cfg_t``                  Configuration for every tile. ``inject_hold`` is ``HOLD.INJECT``
                                                                              or a mode disagreement.
   ``mode_known_o``                          out   1                          ``MODE`` holds a mode that was written, adopted or chosen after
                                                                              ``por_n``
   ``mode_known_next_o``, ``mode_next_o``    out   1, ``route_mode_e``        The values ``mode_known_o`` and ``MODE.ROUTE`` take at the next
                                                                              edge outside a power-on reset
   ``mode_adopt_i``, ``mode_adopt_value_i``  in    1, ``route_mode_e``        A neighbor side reports one agreed mode. Taken only while the
                                                                              mode is not known.
   ``mode_default_i``                        in    1                          No side reports a mode at this tier's quiet exit, so the reset
                                                                              value becomes known
   ``mode_match_i``                          in    1                          The whole stack knows this tier's mode (a flop of
                                                                              ``bn_recover``)
   ``held_i``, ``idle_i``                    in    1 each                     AND of the tiles' ``held_o`` and ``idle_o``
   ``all_held_idle_i``, ``recover_i``        in    1 each                     From ``bn_recover``
   ``routed_i``                              in    ``[T-1:0][ROUTED_W-1:0]``  Flits routed per router and cycle
   ``pwr_state_i``                           in    ``pwr_state_e [T-1:0]``    Power state per router
   ``decerr_i``, ``poison_i``, ``stale_i``   in    ``[T-1:0]`` each           One-cycle event pulses from each initiator NI
   ========================================  ====  =========================  ================================================================

Each counter is a ``bn_csr_counter``, which registers the increment and then
adds it, so an event reaches its counter two cycles after the pulse. A write
that clears a counter drops the increment it meets.

Mode changes
~~~~~~~~~~~~

A ``MODE`` write is accepted only while ``bn_recover`` reports the whole
stack held and idle. Requests queued in the initiator NIs carry the first
hop of the mode in force when they were accepted, so each queue in
``bn_ni_init`` sweeps its 32 entries after any change of
``cfg.route_mode``, one entry a cycle, and rewrites the stored route fields
from the stored destination. Injection stays held until the sweep ends,
about 33 cycles later. A request accepted during the sweep is routed in the
new mode and overrides the sweep on its own entry.

The mode is also merged along the stack. ``bn_recover`` sends on
``bond_tier_t.mode`` the mode that this tier and every tier beyond it agree
on, or 3 when any of them does not know its mode or they differ. A neighbor
mode is used only once it has read the same for two cycles, because the two
bits can leave their synchronizers one cycle apart. A tier whose mode is not
known adopts a mode that one side reports. If neither side reports one when
the tier leaves recovery, it takes the reset value, and a tier that has
taken it reports 3 toward a side that does not yet agree, so every tier
takes the value on its own exit. The quiet count (16 cycles) is longer than
a known mode takes to cross the stack (about four cycles a tier), so a tier
never chooses the reset value while a running tier's mode is on its way.
Until the whole stack agrees, ``bn_csr`` holds injection at every initiator
port of the tier through ``cfg.inject_hold``, which the tiles count as held.

``bn_recover`` counts a tier as busy only while its tiles are not all held
and idle, whatever its recovery state. A tier that software has held with
``HOLD.INJECT`` and drained therefore reads as quiet to the rest of the stack.
