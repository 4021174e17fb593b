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
bottom, as the README block diagram shows. Each bond carries 16 vertical
links each way (``bond_fwd_t``, ``bond_bwd_t``) and the tier status
(``bond_tier_t``), and the ``bond_up_*`` ports of the top tier and the
``bond_down_*`` ports of the bottom tier are tied to 0. A tier holds 4x4
``bn_tile``, the register block (``bn_csr``), the reset sequencer
(``bn_rst_seq``), the recovery controller (``bn_recover``) and the edge
tie-offs.

A tile looks like this:

.. code-block:: text

                      bond up (bond_fwd_t / bond_bwd_t)
                               |
                         +-----------+
                         |  bn_vlink |  Up
                         +-----------+
                               |
                  N        +-------+
                  |        |       |
         W ----- bn_router (7 ports) ----- E
                  |        |       |
                  S        +-------+
                               |              Local port:
                         +-----------+          request half  <- bn_ni_init
                         |  bn_vlink |  Down    response half <- bn_ni_tgt
                         +-----------+          output: REQ class -> bn_ni_tgt
                               |                        RSP class -> bn_ni_init
                      bond down
                                      bn_ni_init <-> AXI4 initiator (s_*)
                                      bn_ni_tgt  <-> AXI4 SRAM slice (m_*)

The vertical links sit in ``bn_tile`` beside the router, not inside it. The
router's Up and Down outputs are registered like the others, and ``bn_vlink``
writes its crossing FIFO from that register.

=============  =============================================================================================
Module         Contents
=============  =============================================================================================
``bn_noc``     Four ``bn_tier`` instances with the bond wired through. The top for ``make synth`` and the
               whole-network tests.
``bn_tier``    One die: sixteen ``bn_tile``, the register block ``bn_csr``, the reset sequencer, the
               recovery controller and the edge tie-offs. Flat ports only.
``bn_tile``    ``bn_router``, ``bn_ni_init``, ``bn_ni_tgt`` and two ``bn_vlink``. The block taken through
               ``make pnr``. Coordinates arrive on pins, so all 64 tiles are one module.
``bn_router``  Seven ``bn_inport``, ``bn_route``, ``bn_alloc`` and ``bn_xbar_out``.
``bn_vlink``   Crossing FIFO, gray pointers, credit return and link bring-up for one vertical direction.
=============  =============================================================================================

Units talk through SystemVerilog interfaces with modports (``bn_link_if``
between routers and NIs, ``bn_axi_if`` at the NIs). Every RAM, clock gate,
synchronizer and isolation clamp is a wrapper under ``rtl/lib`` that
synthesis maps to a PDK cell or macro. Bound checker modules under
``rtl/chk`` carry the concurrent assertions.

Logic that several units share is written once and instanced where it is
used:

========================  ==================================================================================
Module                    Used for
========================  ==================================================================================
``bn_due_count``          The per-VC count of credits owed to a sleeping sender, with a width parameter, in
                          ``bn_inport``, ``bn_vlink_rx``, ``bn_ni_init_eject`` and ``bn_ni_tgt_eject``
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
route in the cycle after LT, so that S1 is allocation only and S2 is read,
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
own credits. The port presents one flit a cycle to the crossbar. The Local
output carries request-class flits to ``bn_ni_tgt`` and response-class flits
to ``bn_ni_init``.

Every array sits behind ``bn_ram_1r1w``. In the ASAP7 build an array of
more than 4,096 bits maps to register-file macros, in whichever of the
32x46, 64x64 and 128x64 shapes tiles it in the least area, and a smaller
array stays in flops. The NI arrays follow the same rule.

A horizontal input writes a link flit into its macros straight from
``link_flit_i``, so its data, address and enable reach the write pins a
register's clock-to-output time after the clock edge (43 ps at the fast
corner). A macro asks for 50 ps of hold and the clock uncertainty adds
50 ps, so layout must add delay to every write pin. The flow's hold repair
stops at 20 % of the instance count in buffers, which is short of what the
291-bit write needs. For ``bn_inport`` and ``bn_inport_vert``
``syn/config.mk`` sets ``BN_REPAIR_BUFFER_PERCENT`` to 100 (50 for the
other units), and ``syn/repair_limit.tcl`` passes it to every timing repair
of clock tree synthesis and global routing. The delays also cost area and
switching power, because every flit passes through them.

A vertical input's link flit is the bond entry that ``bn_vlink`` reads, and
it settles as late as 2,338 ps into the cycle. The hold repair adds no delay
where it would break setup, and a buffer is about twice as slow at the slow
corner as at the fast one, so the window at a macro pin cannot hold the
delay. The vertical input (``CREDIT_REG`` 0) therefore lands every flit in
flops at LT and writes the array from them in the next cycle. Flop inputs
need little hold, and the macro pins then have the whole cycle for their
hold delay. A flit that wins S1 in the cycle after it arrived, which happens
when it arrived in an empty VC, is taken from a copy of the landing flops,
so the hop and the credit loop keep their length.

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
levels. A VC bids only when its flit can move: a body flit with a credit, or
a head whose output has a free VC of its kind with a credit. Non-speculative
requests beat speculative ones. Requests and responses have separate VC
allocators, and a packet only ever takes a VC of its own kind (REQ0 for
writes, REQ1 for reads, RSP0 or RSP1 for responses). Because a VC that cannot
move never bids, a request head stuck on VC allocation cannot starve the
response half of the Local port.

Routing
~~~~~~~

``bn_route`` is one combinational function used by every input port for the
next hop and by both NIs for the first hop. It returns the admissible set and
the fixed pick for a packet entering a router. Write requests and all XYZ
traffic take the pick. Reads and responses select at LT among the admissible
ports by credits (buffer-level selection) or by cost (cost selection).
For cost selection the input port looks up the head's destination in the
rank table of ``bn_cost`` in the LT cycle, applies the sleep flags, and
stores the chosen port with the flit, as buffer-level selection does. The
rules are in the Interface Specification, section Routing.

Timing
~~~~~~

S1 is the critical stage of the router. Its paths start at the input VC
state and the output credit counters, pass both allocator levels, and end in
the output VC state, the credit counters, the S2 registers and the
read enables of the input arrays. Four choices keep it inside the period:

* The routed-flit count for the cost unit and the tile's status is taken
  from the grants and registered before it is used.
* Every arbiter orders its requesters from its registered pointer alone, so a
  request passes one AND plane, and a grant is one-hot or zero, so the
  winner's fields are picked with AND-OR muxes and no index is decoded.
* The output VC state and credits, which arrive last, enter allocation
  through an AND-OR on the decoded route of each input VC.
* The cost unit spreads its minimum, add and compare over four stages, and
  the rank table holds stored compares only.

The tile is laid out unit by unit, so a path between units starts at a flop
of the sending unit or ends at flops of the receiving unit, with at most an
isolation clamp or a strap mask between them:

* ``bn_cost`` hands its whole rank table (64 entries of 6 bits) and a
  registered copy of the sleep flags to every input port, straight from
  flops. Each input port looks up its heads' destinations itself, so the
  selection at LT runs from the link input to the slot registers inside
  the port and no path passes through ``bn_cost``.
* ``wake_o`` of an input port is a flop, loaded at LT with the decoded
  output of each arriving head. ``bn_router`` ORs these flags for each
  output and registers the result toward each horizontal neighbor, so the
  OR is not on the link and the link ``wake`` rises two cycles after LT.
* ``bn_router`` masks the cost entry toward each horizontal neighbor with
  that output's closed flag, which it decodes from the neighbor flags, and
  registers it, so the entry reaches the link from a flop and its clamp.
* An input port reports its owed credits per VC (``owed_o``) beside
  ``idle_o``, and ``bn_router`` masks them with the restart flags of
  senders that are down. ``restart_i`` therefore reaches no output of the
  port.
* Every output is registered, Up and Down too, and ``bn_vlink`` writes its
  crossing FIFO from the output register.
* A vertical input (``bn_inport`` with ``CREDIT_REG`` 0) drives only its
  registered owed flags, because ``bn_vlink`` does its own lending, and
  ``bn_alloc`` adds the slot that its S1 grant frees (``FREE_RETURN``,
  ``in_owed_i`` to ``in_credit_o``).
* A vertical output spends a credit in the cycle it reaches the router. The
  sender side of ``bn_vlink`` decides it from its own flops (the synchronized
  gray count, the delivered count and the sign of the owe count) and gates it
  with the router domain reset from ``bn_pwr`` (``vlink_rst_n_o``), because a
  router that is powered off must see no credit arrive. The allocator takes
  it on a port of its own (``out_credit_new_i``) and ORs it with the credit
  flag of ``bn_xbar_out``.

The vertical ports are arranged for it as well:

* Every output is registered, the Up and Down outputs too. A flit read from
  an input array crosses only the crossbar before a flop, and ``bn_vlink``
  writes its crossing FIFO from the output register.
* A vertical input (``bn_inport`` with ``CREDIT_REG`` 0) returns the credit
  of every freed slot at once, because ``bn_vlink`` does its own lending. It
  drives only its registered owed flags, and ``bn_alloc`` adds the slot
  that its S1 grant frees (``FREE_RETURN``, ``in_owed_i`` to
  ``in_credit_o``). The receiver side of
  ``bn_vlink`` settles its lending rules from its own flops, so the grant
  passes only its last gates before its gray credit count.
* A vertical output spends a credit in the cycle it reaches the router.
  The sender side of ``bn_vlink`` decides the credit from flops only (its
  synchronized gray count, its delivered count, the sign of its owe count
  and its copy of the router domain reset). The compare of the two counts
  meets the other terms in the last gates. The allocator takes it on a port
  of its own (``out_credit_new_i``) and ORs it with the credit flag of
  ``bn_xbar_out``, which adds it to its count without a bypass.

The vertical credit return starts at flops of the sender side of
``bn_vlink``, passes the strap mask, both allocator levels and the
allocator's completion of the vertical input's credit, then the isolation
clamp, and ends in the last gates of the receiver side before its gray
credit count. No logic outside the units lies on it but the mask and the
clamp, so each crossing starts at a flop of the sender or ends at flops of
the receiver. The allocator's share of the period is therefore a through
path from ``out_credit_new_i`` to ``in_credit_o``, which the port budgets
give to ``bn_alloc`` alone. The tier straps
(``up_absent_i``, ``down_absent_i``) mask the vertical outputs' credit and
ready. They change only while the tile is in reset, so the constraints time
them as false paths. The constraints are in ``syn/README.rst``.

Vertical links
--------------

A vertical link joins a tile's Up port to the Down port of the tile above.
The sender keeps the crossing FIFO (eight entries of ``vlink_entry_t``, in
flops on its own clock) and writes it from the router's output register,
one cycle after S2. The slot is claimed a cycle earlier: the gray-coded
write pointer advances on the edge where the flit enters the output
register, decided from flops (the S2 valid and VC of ``bn_xbar_out`` and
the link's own session and discard state). A cost entry claims its slot in
the cycle it arrives from the router and is written from a register in the
next. A claimed slot is always written, also across a link-down or a
clear, so the pointer never names an entry that was not stored. The write
pointer reaches the far receiver through a two-flop synchronizer. The
receiver's read pointer crosses back and selects the entry, and the
receiver writes one entry a cycle into its Up or Down input port. Credits
return as per-VC gray counts that the sender synchronizes and compares with
its own count.

The far receiver reads an entry at least 1 + *p* cycles after its pointer
changed, so the entry has been stable for at least one full cycle before
the far end captures it. The bond entry path must therefore be a path of at
least one cycle between the two tier clocks, which the constraints keep
(syn/README.rst, section Constraints).

Both tiers run at one frequency, so the FIFO occupancy is bounded and any
phase and slow drift are tolerated. The hop inside the link is designed for
5 cycles or fewer. Every flop of a die runs on that die's clock, and the only
crossings in the design are these FIFOs, the ``bond_tier_t`` status and the
reset synchronizers.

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

``bn_vlink`` hides link sessions from the router. Toward the router it is a
receiver and sender that are up whenever the tier is out of link reset, so
the router's credit counters never restart on a link reset. The link
reconciles them instead:

* The sender side tracks the credits the router holds. While the link is
  down it drops the router's flits, and the rest of any packet the session
  end cut, and hands their credits straight back. The first credits of a
  new session only back what the router already holds, and later ones are
  passed on.
* The receiver side counts the router input slots it holds and lends them
  across the bond. A VC with a cut packet lends nothing until its poisoned
  tail has been placed, which happens as soon as that VC has a free slot
  and the router input is not taken by a bond flit. If the poisoned tail
  keeps losing the input, the receiver stops lending on every VC for a
  while so that the far sender leaves it a cycle.
* Bring-up waits until the router input has advertised its full depth to
  the link after a core reset. Credits the far router kept from the last
  session are then backed by real slots.

Each ``bn_vlink`` gets two resets: ``rst_link_n``, which drops ``alive`` and
stops FIFO writes at the next edge, and the core ``rst_n`` eight cycles
later. A link-down seen from the far end follows the same order inside the link,
where a small counter delays the clearing of the session's pointers and
counters and then the return of ``alive``. Clearing the pointers only after
the far end has seen ``alive`` low keeps a pointer change and a link-down
from crossing in different synchronizers and pushing a stale flit into the
running tier.

An all-zero bond is taken as the stack end only after a wait far longer
than any reset, because a far tier in reset reads the same, and the link
then acts as an empty receiver toward the router. A vertical link counts as
idle only once it is up, unless ``tier_id`` places the tile at the end of the
stack on that side, or the session is down while the far router reads
``sleep`` = 1. The link clears its pointers for about 12 cycles after the far
router powers off, and a neighbor that counted this as work would abort its
own drain, so the router also counts its Up and Down credits toward idle only
while the bond session is up.

Network interfaces
------------------

Initiator NI
~~~~~~~~~~~~

``bn_ni_init`` decodes the address, reserves a slot, packetizes and injects.
It has 32 read slots, each with eight beats of read-data storage (a 256 x
256-bit 1R1W array, written from the network and read to R), and 32 write
slots. A request is issued only once a slot of its kind is free, so every
response that comes back has a place to go and the response class always
drains. Write bursts are collected in a staging buffer of two bursts and a
write packet is injected once its burst is complete. Addresses outside the
map and bursts longer than eight beats are answered by the NI itself.

The slots of one ID and direction form a release list. Its tables are a
tail pointer and a non-empty flag per ID, and a next pointer and a first flag
per slot, all in flops. The first flag marks the head of each list. The list
works as a three-step pipeline:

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
slot and releases every ID in order (Protocol Models).

Responses from the network are matched to their slot by tag and epoch. A
response is accepted only when its slot holds an injected transaction of the
same epoch. Anything else is counted as stale and discarded.

R beats leave through one arbiter over the head slots of all IDs. It stays
with a burst while that burst's beats are present, so bursts of different
IDs interleave only while one waits for data from the network. A beat that
the NI answers itself (an error, or the remainder of a cut or aborted read)
reads no storage and carries RDATA 0.

On the rising edge of ``recover_i`` the NI advances its epoch and marks every
injected, unfinished slot as aborted. The register that finds the edge
resets to 1, the value that ``bn_recover`` takes in its own reset, so the
end of a reset is never taken for an edge, however far apart the two resets
are released. A tier reset by ``rst_n`` sees its edge in the link reset's
lead. A request accepted in the first cycle after reset therefore keeps its
slot and completes after recovery. The beats that a read has already
received may still be returned, and its remaining beats wait as SLVERR until
recovery ends. Requests held behind the injection hold do not keep the NI
from reporting idle, because they enter the network only after the hold,
with the epoch and mode of that time.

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
the NI alternates between RSP0 and RSP1 when they are equal. A write
response is one flit, so it may take the other VC while a read burst waits
for credits on its own. The NI reports idle only when every credit has come
home in both directions: its own ejection buffers have advertised their full
depth to the router and it holds every credit for the router's Local input.

Clocks and resets
-----------------

Each tier has one clock, shared by the NIs, the routers, the recovery
controller and the register port. Tier clocks have one frequency and any
phase.

``por_n`` and ``rst_n`` are synchronized by ``bn_rst_seq``, which drives the
link reset at once and the core reset eight cycles later, and releases both
together. The link reset lasts at least sixteen cycles after either input
is released, so a reset of one tier is seen by every other tier before the
reset tier comes out. Every flop is reset synchronously except the synchronizer's own
stages. A power-on reset takes the same lead as ``rst_n``. Its reset of the
sticky registers waits for the core reset, because the routing mode is one
of them and the routers still run in the lead.

An AXI port must accept nothing from the first cycle of the core reset, but
a flop on a synchronous reset still shows its old value in that cycle. The
NIs therefore close their AXI ports with flops that the sequencer's next
value of the core reset clears (``rst_next_n``, the D input of its ``rst_n``
flop), so these flops fall at the same edge as ``rst_n``. Every valid output
is such a flop, and every ready is gated by one.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Flops cleared by ``rst_next_n``
   * - ``bn_ni_init``
     - The R and B valid registers, a port-open flop in each of the read
       and write sides, which gates ``arready``, ``awready`` and ``wready``,
       and the register that finds the recovery edge
   * - ``bn_ni_tgt``
     - The AW, W and AR valid registers and ``run``, which gates
       ``bready``, ``rready`` and the link ``ready``

This keeps every flop on a synchronous reset and keeps the NI's own reset
net, which reaches the unit late and fans out to every flop, off the paths
to its AXI outputs. An asynchronous clear would put that late net back on
the outputs through the clear pins, and a reset flop of the NI's own would
fall a cycle late unless it were loaded from the same next value.

The port-open flops follow ``rst_next_n`` alone, so the initiator port can
accept a request in the first cycle after reset. The valid registers and
``run`` are cleared by ``rst_n`` as well and stay low in that cycle. The
register that finds the recovery edge reads 1 from the first reset cycle, so
no abort is taken in reset and ``abort`` needs no reset term.

The tile and the register block close their ports in the link reset as
well, each with one flop loaded from the next value of both resets
(``port_open_next``, which ``bn_tier`` forms from the sequencer's
``rst_link_next_n`` and ``rst_next_n``). In ``bn_tile`` the flop gates every
AXI valid and ready. In ``bn_csr`` it forces PSLVERR and gates the mode
adoption and default.

``bn_recover`` puts the tier into recovery after its own reset and whenever
it sees another tier's reset over the bond. It holds injection at every
initiator NI until the whole network has been quiet for sixteen cycles, then
lets the NIs answer their aborted transactions with SLVERR. The bond status
(``bond_tier_t``) carries reset, busy and running flags merged along the
stack, so the top and bottom tiers see all four. The exact rules, and what a
tester may observe, are in the Interface Specification, section Resets.

A tier's ``rst_n`` must also reset the initiators and slices attached to it.
An SRAM slice that kept an answer pending across the reset would otherwise
hand an old response to the NI, which would pair it with a new request.

Reset rule
~~~~~~~~~~

A reset reaches flops only at their synchronous reset. No unit output and
no path between units passes an AND with a reset, and a signal whose flops
are already held in reset is not gated with it again. The tier's link reset
is therefore the reset of the vertical link's session flops, so ``alive``,
the session flag and ``ready`` toward the router fall at the edge after it
is asserted. The vertical link gates its credit toward the router with its
own registered copy of the router domain reset (section Power sequence),
and the allocator returns the vertical inputs' credits without the router
reset, because the isolation clamp and the link's slot count hold them in
that reset. A reset enters a clock-gate enable (``!rst_n || ...``) only
where a synchronously reset flop behind the gate needs its clock in reset.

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

The router registers the entry once more toward each horizontal neighbor,
after the mask of closed outputs, so it appears on a horizontal link one
cycle after it leaves ``cost_o``. The vertical link takes it from
``cost_o`` and registers it itself.

A change of the count or of the mode marks every entry dirty, so under
steady load every entry is recomputed every 64 cycles and sent only when it
moves by the hysteresis. The rank table holds the three axis compares of
each destination. The input port applies the no-direction rule and the
sleep flags when it looks an entry up. ``bn_cost`` registers the sleep
flags before it hands them on, because the router decodes them from the
far flags and its own wake requests, so selection sees a change of them
one cycle later.

The vertical link's FIFO takes a cost-only entry whenever the link is up,
without a credit. The FIFO is written at most once a cycle and read once a
cycle, so cost entries add no occupancy beyond what a stream of flits
already reaches. At a bring-up the far reader can start up to about three
cycles after the local writer, which leaves the occupancy below the eight
entries.

The FIFO keeps eight entries, although the link pair proofs find no more
than 6 occupied as the sender sees it (Verification Plan, section FIFO
occupancy), because those proofs start from a reset of both tiers and do not
cover a session brought up again after a far reset or a sleep.

Ports
~~~~~

===============================================  =========  ==============================================
Port                                             Direction  Use
===============================================  =========  ==============================================
``MESH_X``, ``MESH_Y``, ``MESH_Z``               parameter  Mesh size, used for the edge and the hop-count
                                                            reset values
``clk``, ``rst_n``                               input      Router clock and synchronous reset
``node_i`` (``node_t``)                          input      Own coordinates, stable while out of reset
``mode_i`` (``route_mode_e``)                    input      Routing mode, which sets the legal next hops
                                                            of V
``decay_shift_i`` [3:0]                          input      ``COST_DECAY_SHIFT``
``clamp_i`` [7:0]                                input      ``COST_CLAMP``
``hyst_i`` [7:0]                                 input      ``COST_HYST``
``routed_i`` [``ROUTED_W``-1:0]                  input      Flits routed by the crossbar in the previous
                                                            cycle (``routed_o`` of ``bn_router``, which is
                                                            registered)
``link_up_i`` (``port_mask_t``)                  input      Bit ``p`` is 1 while the link toward neighbor
                                                            ``p`` is up in both directions. A rising edge
                                                            is a bring-up. Bit 0 is unused.
``asleep_i`` (``port_mask_t``)                   input      Bit ``p`` is 1 while neighbor ``p`` is asleep
                                                            and not being woken. The router drives it from
                                                            the neighbor's ``sleep`` and link state,
                                                            cleared while it drives ``wake`` toward that
                                                            neighbor. Bit 0 is unused.
``cost_i`` (``cost_msg_t`` [``NUM_PORTS``-1:0])  input      Entry arriving from neighbor ``p`` in this
                                                            cycle. Bit 0 is unused.
``cost_o`` (``cost_msg_t``)                      output     Entry sent to all six neighbors in this cycle,
                                                            from a register
``rank_o`` (``rank_t`` [``NUM_NODES``-1:0])      output     Rank table, entry ``d`` for destination ``d``,
                                                            from flops
``asleep_o`` (``port_mask_t``)                   output     ``asleep_i`` of the previous cycle, from
                                                            flops. Bit 0 is 0.
``idle_o``                                       output     Nothing dirty, nothing held back, nothing to
                                                            resend, the pipeline empty and the routed-flit
                                                            count at zero
===============================================  =========  ==============================================

Timing
~~~~~~

An entry on ``cost_i`` is registered, written into the copy in the next
cycle and marks its destination dirty. A rank written by S2 appears on
``rank_o`` in the next cycle, and ``asleep_o`` follows ``asleep_i`` one cycle
later. ``routed_i`` is added to the count at the end of its cycle, and a
rising edge of ``link_up_i`` sets the resend mask in the next cycle.

Power
-----

Each tile has an always-on domain and a router domain. The always-on domain
holds ``bn_pwr``, both NIs, the vertical links, the registers that carry the
power flags across the tile edge and the tier's register block, which holds
all configuration. The router domain is ``bn_router`` alone. Its clock
passes through one ``bn_clk_gate`` driven by ``bn_pwr``, and every output
that leaves it passes through ``bn_iso_clamp`` (in ``bn_link_iso`` for the
interface links). A powered-down router reads as idle and drained through
its clamps. The vertical links are never powered down. Their data path has
its own clock gate and their link state stays clocked.

The power flags (``alive``, ``sleep``, ``ready`` and ``hold``) never come
from the router domain. ``bn_tile`` drives them from ``bn_pwr`` and its own
flops after the clamps, so the one isolated cycle of an aborted commit does
not drop a link.

Clock enables
~~~~~~~~~~~~~

Inside the router every group of flops that moves together has its own
``bn_clk_gate``, so at low load only the groups that carry a flit are
clocked. An enable in the input ports and the output stage is decoded from
flops of its own unit, because a clock gate sits at the head of its branch
and a grant or a credit that settles late in the cycle cannot reach it in
time. The grants and credits are data and write or read enables of the
flops and arrays behind the gate. The one exception is the write of a link
flit into a horizontal or Local input array, which opens that array's gate in
the flit's own cycle. An enable includes the router reset only where a flop
behind the gate has a synchronous reset.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Group
     - Clocked while
   * - Input VC (pointers, count, owed credits, front flit), per VC
     - A slot is neither held nor owed (so a flit can arrive), a flit is
       held, a credit is owed to a sender seen up in the last cycle, a
       credit is on its way, or credits are due to a sleeping sender
   * - Input slot fields (head, tail, output), per half
     - A slot of the half is neither held nor owed
   * - Input slot route fields (next-hop route)
     - A next-hop route is stored
   * - Lookahead registers and wake flags
     - A slot is neither held nor owed, or a route is being computed
   * - Landing flops of a vertical input
     - A flit arrives, or one landed in the last cycle
   * - Copy of the landing flops
     - A flit landed in the last cycle
   * - Input storage array, per half
     - The half holds a flit, one cycle after a read, and on a write (an
       arriving flit, or a landed one on a vertical input)
   * - S2 registers of an input
     - The input holds a flit or has one in S2
   * - Output VC state and credit counters
     - Not gated, because an allocation or a receiver's first credit can
       come in any cycle (140 flops)
   * - Crossbar select, per output
     - The output holds a credit or has a flit in S2, and always on Up and
       Down, which can spend a credit in the cycle it arrives
   * - Output register, per output
     - A flit enters or leaves it
   * - VC ownership in the allocator, per input
     - The input wins a VC or moves a flit
   * - Round-robin pointer, per arbiter
     - The arbiter grants
   * - Cost tables (V, last sent, rank, neighbor copies), per eight entries
     - One of the eight entries is written
   * - Sleep flags of the cost unit
     - A flag changes
   * - Vertical link data path
     - The router clock runs or the link has work

Power sequence
~~~~~~~~~~~~~~

``bn_pwr`` runs one sequence per tile. The reported ``PWR_STATE`` is given
for each step. ``sleep_o`` is a flop of its own, outside the step, because
it outlives an abort.

Every output of ``bn_pwr`` but two is a flop. The outputs that follow the
step are loaded from the next step, so they change at the same clock edge
as the step does and the sequence takes no extra cycle. The exceptions are
the next values of two flops, which each vertical link registers as its own
copy. ``router_rst_n_next_o`` is the router domain reset of the next step,
decoded from the step, the reset count and ``pctl_off_ack_i``, and the
link's copy closes its credit toward the router in the first cycle of the
reset. ``sleep_next_o`` is the next value of ``sleep_o``, and the link's
copy drives ``sleep`` on the bond. Both copies change at the same edge as
the flops of ``bn_pwr``. The one term that is not registered is the
arrival enable of a gated step. ``bn_tile`` forms the
router clock enable as ``router_en_o`` or ``arrive_en_o`` with an arrival
or a flag change, because an arriving flit must turn the clock on in its
own cycle.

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
``ready`` and ``hold`` where they enter the tile and hands them to the
router on its link interfaces. The vertical links pass the far ``sleep`` and
``hold`` through two-flop synchronizers, and register the next value of
this router's ``sleep`` for the bond, so every bond flag leaves a flop of
the link. A
router output is closed when its link is down or the neighbor asks to sleep.
A closed output allocates no new VC, sends no cost entry, and a head flit
that waits for it drives ``wake`` from a register. A packet that already
holds its VC finishes. The tile answers each horizontal neighbor with a
``hold`` flop that rises one cycle after the neighbor's ``sleep`` was seen
with the output drained (no VC allocated, nothing in S2 or the output
register) and no credit sent toward it. The vertical link does the same with
its crossing FIFO empty as the sender sees it. Each NI answers for its own
injection and credits. An output stays closed while its own ``hold`` is
still 1, because the hold flop falls one cycle after the neighbor's
``sleep`` and nothing may be sent while it reads 1.

A router input advertises credits only while its sender is alive and not
asleep, and reloads its owed count to the full depth while the sender is
not alive. While the sender is alive and asleep it still returns the credit
of each flit the sender put into it, counted per VC in a ``bn_due_count``,
so a router that aborts a drain and keeps ``sleep`` high can finish its
packets. The vertical link receiver and both NIs keep the same count. Every
``hold`` stays 1 until the neighbor's ``sleep`` falls, because these credits
may still pass after it rises.

An output clears its credit counter while its receiver is not ready, except
on Up and Down, where the vertical link keeps its own account across bond
sessions. A router power-off ends the bond session one cycle after
``links_on_o`` falls (the link registers its copy, ``vlink_on_o``). During
the router reset the link moves its count of the router's credits to a
refund count, and pays it back one credit a cycle once the router is out of
reset. The tile clocks a stopped router for one cycle after any flag change
it must see, without touching the idle count.

Wake path
~~~~~~~~~

A head flit written at LT raises ``wake`` toward a horizontal neighbor two
cycles later, from the router's register after the OR of its input ports,
which reaches the next router one cycle before the flit. Toward a vertical
link the flag rises in the cycle after LT and the link registers it. A
head that waits for a closed output keeps ``wake`` high. The initiator NI
wakes the router while a request waits at its AXI port or in its queues
(unless injection is held), and the target NI while a slice response is
waiting. ``bn_pwr`` also counts any flit, cost entry or credit reaching the
router as an arrival, turns the clock on for that cycle, and returns to
ACTIVE. Across the bond the wake is held for three cycles after it falls so
that the far clock samples it at any phase.

Power controller ports
~~~~~~~~~~~~~~~~~~~~~~

.. table:: ``bn_pwr``

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Tier clock (ungated) and the tile's core reset
   * - ``gate_threshold_i``
     - in
     - 16
     - ``GATE_THRESHOLD``; 0 disables clock gating
   * - ``off_threshold_i``
     - in
     - 24
     - ``OFF_THRESHOLD``; 0 disables power-off
   * - ``idle_i``
     - in
     - 1
     - The tile is idle (router, both NIs, both vertical links)
   * - ``arrive_i``
     - in
     - 1
     - A flit, a cost entry or a credit reaches the router in this cycle
   * - ``wake_i``
     - in
     - 1
     - Lookahead wake from a neighbor link or either NI
   * - ``router_up_i``
     - in
     - 1
     - The router domain is out of reset and every link toward an awake
       neighbor is up
   * - ``hold_all_i``
     - in
     - 1
     - Every neighbor and both NIs answer ``hold`` = 1
   * - ``hold_none_i``
     - in
     - 1
     - No neighbor and neither NI answers ``hold`` = 1
   * - ``router_en_o``
     - out
     - 1
     - The router clock runs for the whole step (ACTIVE, RESET and WAKE)
   * - ``arrive_en_o``
     - out
     - 1
     - The step is GATED or DRAIN, so an arrival or a change of a neighbor
       flag the router reads enables the clock in its own cycle, without
       restarting the idle count
   * - ``router_rst_n_o``
     - out
     - 1
     - Router domain reset for power-up (active low, ANDed with ``rst_n``)
   * - ``router_rst_n_next_o``
     - out
     - 1
     - Router domain reset of the next step (active low, not registered),
       which each vertical link registers as its own copy of
       ``router_rst_n_o``
   * - ``iso_o``
     - out
     - 1
     - Isolation of the router domain edges that have no copy of their own
       (the NI and vertical link credits toward the router and the status)
   * - ``iso_copy_o``
     - out
     - ``ISO_COPIES``
     - Copies of ``iso_o``. The tile gives one to the clamps of each
       horizontal link output port (forward and backward half apart), one to
       each of the Up and Down outputs and one to both NI outputs, so every
       link output leaves a flop of its own and its clamp
   * - ``sleep_o``
     - out
     - 1
     - ``sleep`` on every link of the router
   * - ``sleep_next_o``
     - out
     - 1
     - Next value of ``sleep_o`` (not registered), which each vertical link
       registers for the bond
   * - ``links_on_o``
     - out
     - 1
     - ``alive`` and ``ready`` on every link of the router
   * - ``vlink_on_o``
     - out
     - ``VLINK_COPIES``
     - Copies of ``links_on_o``, one for each vertical link session
   * - ``state_o``
     - out
     - 2
     - ``pwr_state_e`` for ``PWR_STATE``
   * - ``pctl_off_req_o``
     - out
     - 1
     - Four-phase request to the tile power controller
   * - ``pctl_off_ack_i``
     - in
     - 1
     - Power controller acknowledge

Register block
--------------

``bn_csr`` is the tier's APB4 subordinate. It sits in the always-on domain on
the tier clock and holds the only copy of the configuration, which it drives
to every tile on ``cfg_o``. The routers, both NIs and the power controller
read it from there and keep no copy, so a router that wakes from Off routes
in the current mode at once. Every transfer completes in its access phase.
The register map and the access rules are in the Interface Specification,
section Registers.

Nothing from the tiles reaches ``prdata`` in the cycle it arrives: the
status behind ``STATUS`` and ``PWR_STATE`` is registered, and the counts go
through each counter's increment register. ``cfg_o`` leaves from flops,
except that ``inject_hold`` is the OR of ``HOLD.INJECT`` and the mode
agreement, which ``bn_recover`` registers from the next modes so that it
changes at the same edge as the modes it compares. The read path from
``paddr`` to ``prdata`` is combinational, because a transfer has no wait
state. ``include/bn_noc_regs.h`` gives the map to software, and ``make
lint`` checks it against ``bn_csr`` (``scripts/regs_check.sh``).

.. table:: ``bn_csr`` ports

   ========================================  ====  =========================  ================================
   Port                                      Dir   Type                       Description
   ========================================  ====  =========================  ================================
   ``clk``                                   in    1                          Tier clock
   ``por_n``                                 in    1                          Synchronized power-on reset,
                                                                              resets the sticky registers
   ``rst_n``                                 in    1                          Tier link reset (it covers the
                                                                              core reset). Resets ``HOLD``,
                                                                              the counters and the status.
   ``port_open_next_i``                      in    1                          Next value of the port-open
                                                                              condition, loaded into the flop
                                                                              that closes the APB port
   ``tier_id``                               in    ``coord_t``                Tier strap, read back in
                                                                              ``GEOMETRY``
   ``apb``                                         ``bn_apb_if.subordinate``  Register port, wired to the
                                                                              tier's flat APB pins
   ``cfg_o``                                 out   ``cfg_t``                  Configuration for every tile.
                                                                              ``inject_hold`` is
                                                                              ``HOLD.INJECT`` or a mode
                                                                              disagreement.
   ``mode_known_o``                          out   1                          ``MODE`` holds a mode that was
                                                                              written, adopted or chosen after
                                                                              ``por_n``
   ``mode_known_next_o``, ``mode_next_o``    out   1, ``route_mode_e``        The values ``mode_known_o`` and
                                                                              ``MODE.ROUTE`` take at the next
                                                                              edge outside a power-on reset
   ``mode_adopt_i``, ``mode_adopt_value_i``  in    1, ``route_mode_e``        A neighbor side reports one
                                                                              agreed mode. Taken only while
                                                                              the mode is not known.
   ``mode_default_i``                        in    1                          No side reports a mode at this
                                                                              tier's quiet exit, so the reset
                                                                              value becomes known
   ``mode_match_i``                          in    1                          The whole stack knows this
                                                                              tier's mode (a flop of
                                                                              ``bn_recover``)
   ``held_i``, ``idle_i``                    in    1 each                     AND of the tiles' ``held_o`` and
                                                                              ``idle_o``
   ``all_held_idle_i``, ``recover_i``        in    1 each                     From ``bn_recover``
   ``routed_i``                              in    ``[T-1:0][ROUTED_W-1:0]``  Flits routed per router and
                                                                              cycle
   ``pwr_state_i``                           in    ``pwr_state_e [T-1:0]``    Power state per router
   ``decerr_i``, ``poison_i``, ``stale_i``   in    ``[T-1:0]`` each           One-cycle event pulses from each
                                                                              initiator NI
   ========================================  ====  =========================  ================================

Each counter is a ``bn_csr_counter``: the increment is registered and then
added, so an event reaches its counter two cycles after the pulse. The three
event counters add the pulses of all sixteen tiles in one cycle. A write that
clears a counter drops the increment it meets.

Mode changes
~~~~~~~~~~~~

A ``MODE`` write is accepted only while ``bn_recover`` reports the whole
stack held and idle. Requests that the initiator NIs accepted before the
change still carry the old mode's first hop, because the route is computed
at acceptance. Each queue in ``bn_ni_init`` therefore sweeps its 32 entries
after any change of ``cfg.route_mode``, one entry a cycle, and rewrites the
stored route fields from the stored destination. Injection stays held until
the sweep has passed every entry, about 33 cycles. A request accepted during
the sweep is routed in the new mode and overrides the sweep on its own entry.

The mode is also merged along the stack. ``bn_recover`` sends on
``bond_tier_t.mode`` the mode that this tier and every tier beyond it agree
on, or 3 when any of them does not know its mode or they differ. A neighbor
mode is used only once it has read the same for two cycles, because the two
bits can leave their synchronizers one cycle apart. A tier whose mode is not
known adopts a mode that one side reports. If neither side reports one when
the tier leaves recovery, no tier knows a mode and the tier takes the reset
value. Every tier then leaves recovery with that same value. A tier that
has taken it reports 3 toward a side that does not yet agree, so its
neighbors cannot adopt from it and must take the value on their own exit.
The quiet count (16 cycles) is longer than a known mode takes to be adopted
across the stack (about four cycles a tier), so a tier never chooses the
reset value while a running tier's mode is still on its way. Until the whole stack agrees, ``bn_csr``
holds injection at every initiator port of the tier through
``cfg.inject_hold``. The tiles count that hold as held, so it never keeps
recovery or ``STATUS.ALL_HELD_IDLE`` from completing.

``bn_recover`` counts a tier as busy only while its tiles are not all held
and idle, whatever its recovery state. A tier that software has held with
``HOLD.INJECT`` and drained therefore reads as quiet to the rest of the stack.
