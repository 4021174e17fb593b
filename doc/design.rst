Bastnasite-NoC Design Guide
===========================

Bastnasite-NoC is a 4x4x4 mesh network for a stack of four identical
hybrid-bonded dies. Each die is a tier of sixteen tiles, and each tile holds
a seven-port wormhole router, an initiator NI (``bn_ni_init``) for the tile's
AXI4 initiator, a target NI (``bn_ni_tgt``) for its SRAM slice, and two
vertical link adapters (``bn_vlink``). This guide explains how the blocks
work so that you can integrate, modify or debug them. The ports, formats,
rules and numbers that verification depends on are given once, in the
Bastnasite-NoC Interface Specification, and are not repeated here.

Structure
---------

.. code-block:: text

               bn_noc
   +--------------------------------+
   |  tier 3   bn_tier (z = 3)      |   bond_up_* of the top tier tied to 0
   +--------------------------------+
        |  bond: 16 x (fwd, bwd) each way, plus bond_tier_t
   +--------------------------------+
   |  tier 2   bn_tier (z = 2)      |
   +--------------------------------+
        |
   +--------------------------------+
   |  tier 1   bn_tier (z = 1)      |
   +--------------------------------+
        |
   +--------------------------------+
   |  tier 0   bn_tier (z = 0)      |   bond_down_* of the bottom tier tied to 0
   +--------------------------------+

   bn_tier: 4x4 bn_tile, register port, reset sequencer (bn_rst_seq),
            recovery controller (bn_recover), edge tie-offs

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
router's Up and Down outputs leave S2 without an output register, and the
crossing FIFO in ``bn_vlink`` captures them at the clock edge in its place.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``bn_noc``
     - Four ``bn_tier`` instances with the bond wired through. The top for
       ``make synth`` and the whole-network tests.
   * - ``bn_tier``
     - One die: sixteen ``bn_tile``, the register port, the reset
       sequencer, the recovery controller and the edge tie-offs. Flat ports
       only.
   * - ``bn_tile``
     - ``bn_router``, ``bn_ni_init``, ``bn_ni_tgt`` and two ``bn_vlink``. The
       block taken through ``make pnr``. Coordinates arrive on pins, so all
       64 tiles are one module.
   * - ``bn_router``
     - Seven ``bn_inport``, ``bn_route``, ``bn_alloc`` and ``bn_xbar_out``.
   * - ``bn_vlink``
     - Crossing FIFO, gray pointers, credit return and link bring-up for one
       vertical direction.

Units talk through SystemVerilog interfaces with modports (``bn_link_if``
between routers and NIs, ``bn_axi_if`` at the NIs). Every RAM, clock gate,
synchronizer and isolation clamp is a wrapper under ``rtl/lib`` that
synthesis maps to a PDK cell or macro. Bound checker modules under
``rtl/chk`` carry the concurrent assertions.

Router
------

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - LT
     - Link traversal. The flit is written into its input VC. A head flit's
       output port is selected here from the route fields it carries, and
       stored with it.
   * - S1
     - VC and switch allocation. A head flit bids for the switch
       speculatively while its VC allocation is in progress. In the same
       cycle a route unit per input port computes the next router's
       admissible set and pick for a head that arrived in the previous cycle.
   * - S2
     - VC storage read (address fixed at the end of S1), crossbar, header
       rewrite with the next router's route fields, and the output register.

A horizontal hop takes three cycles. Selection was moved into LT and the
next-hop route into the cycle after LT so that S1 is allocation only and S2
is read, crossbar and header mux, which fits 400 MHz at the ASAP7 slow
corner.

Input buffers
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Input port
     - Depth per VC
     - VCs
     - Storage
   * - East, West, North, South
     - 5
     - 4
     - 1R1W array, 20 entries, register-file macros
   * - Up, Down
     - 8
     - 4
     - 1R1W array, 32 entries, register-file macros
   * - Local
     - 5
     - 2 + 2
     - Two 1R1W arrays of 10 entries, flops

The Local port has two halves. ``bn_ni_init`` writes the request VCs over its
own link and ``bn_ni_tgt`` writes the response VCs over another, each with its
own credits. The port presents one flit a cycle to the crossbar. The Local
output carries request-class flits to ``bn_ni_tgt`` and response-class flits
to ``bn_ni_init``.

Every array sits behind ``bn_ram_1r1w``. In the ASAP7 build an array of
more than 4,096 bits maps to register-file macros, in whichever of the
32x46, 64x64 and 128x64 shapes tiles it in the least area, and a smaller
array stays in flops. The NI arrays follow the same rule. The first
synthesis of the tile placed 43 macros, 35 of 32x46 and 8 of 128x64.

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
ports by credits (buffer-level selection) or by cost (cost selection). The
rank input that cost selection reads is left unconnected until ``bn_cost``
exists, and until then cost selection takes the fixed pick. The rules are
in the Interface Specification, section Routing.

Vertical links
--------------

A vertical link joins a tile's Up port to the Down port of the tile above.
The sender keeps the crossing FIFO (eight entries of ``vlink_entry_t``, in
flops on its own clock) and writes it at the end of S2. Its gray-coded write
pointer reaches the far receiver through a two-flop synchronizer. The
receiver's read pointer crosses back and selects the entry, which has been
stable since before the write pointer was synchronized, and the receiver
writes one entry a cycle into its Up or Down input port. Credits return as
per-VC gray counts that the sender synchronizes and compares with its own
count.

Both tiers run at one frequency, so the FIFO occupancy is bounded and any
phase and slow drift are tolerated. In the vertical link testbench a hop
measured 3 cycles in the fixed-phase and drift runs and at most 4 with
skewed bond bits under drift, against a design target of 5. Every flop of
a die runs on that die's clock, and the only crossings in the design are
these FIFOs, the ``bond_tier_t`` status and the reset synchronizers.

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
stops FIFO writes at once, and the core ``rst_n`` eight cycles later. A
link-down seen from the far end follows the same order inside the link,
where a small counter delays the clearing of the session's pointers and
counters and then the return of ``alive``. Clearing the pointers only after
the far end has seen ``alive`` low keeps a pointer change and a link-down
from crossing in different synchronizers and pushing a stale flit into the
running tier.

An all-zero bond is taken as the stack end only after a wait far longer
than any reset, because a far tier in reset reads the same. The link then
acts as an empty receiver toward the router, so the router's Up or Down
credits stay home. The tile's idle status does not use this flag, because
it also rises for a far tier held in reset for a long time. A vertical link
counts as idle only once it is up, unless ``tier_id`` places the tile at
the top or bottom of the stack on that side.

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
cycle-level Murphi model of this pipeline shows that the list never loses or
repeats a slot and releases every ID in order (see the Protocol Models
document).

Responses from the network are matched to their slot by tag and epoch. A
response is accepted only when its slot holds an injected transaction of the
same epoch. Anything else is counted as stale and discarded.

R beats leave through one arbiter over the head slots of all IDs. It stays
with a burst while that burst's beats are present, so bursts of different
IDs interleave only while one waits for data from the network. A beat that
the NI answers itself (an error, or the remainder of a cut or aborted read)
reads no storage and carries RDATA 0.

On the rising edge of ``recover_i`` the NI advances its epoch and marks every
injected, unfinished slot as aborted. The beats that a read has already
received stay in storage and may still be returned, and its remaining beats
wait as SLVERR until recovery ends. Requests that wait behind the injection
hold do not keep the NI from reporting idle, because they enter the network
only after the hold, with the epoch and mode of that time.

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
together. Every flop is reset synchronously except the synchronizer's own
stages.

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

Cost network (not yet built)
----------------------------

``bn_cost`` will hold the router's 64-entry cost-to-go table, one copy of each
neighbor's table and a rank table. A 64-bit dirty mask drives recomputation
of one entry a cycle over two pipeline stages, and a changed entry is sent on
the sideband beside each link (``cost`` in ``bn_link_if`` and in the vertical
FIFO entry). The rank table stores, per destination, the order of the minimal
axes by neighbor cost (three bits) and is read at LT. The update and
settling rules are in the Interface Specification, section Cost network.

Power
-----

Each tile has an always-on domain and a router domain. The always-on domain
holds ``bn_pwr``, both NIs, the vertical links and the tier's register
block, which holds all configuration. The router domain is ``bn_router``
alone. Its clock passes through one ``bn_clk_gate`` driven by ``bn_pwr``,
and every output that leaves it passes through ``bn_iso_clamp`` (in
``bn_link_iso`` for the interface links). A powered-down router reads as
idle through its clamp. The vertical links are never powered down. Their
data path has its own clock gate and their link state stays clocked.

Clock enables
~~~~~~~~~~~~~

Inside the router every group of flops that moves together has its own
``bn_clk_gate``, so at low load only the groups that carry a flit are
clocked. Every enable includes the router reset, so the synchronous reset
still reaches the gated flops.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Group
     - Clocked while
   * - Input VC (pointers, count, owed credits, front flit), per VC
     - A flit is written or read, or a credit is owed
   * - Input slot table (head, tail, output, next-hop route)
     - A flit is written or its next-hop route is stored
   * - Lookahead registers
     - A head arrives or its route is being computed
   * - Input storage array, per half
     - A flit is written or read, and one cycle after a read
   * - S2 registers of an input
     - The input has a grant or a flit in S2
   * - Output VC state and credit counters, per output
     - The output allocates a VC, sends a flit or receives a credit
   * - Crossbar select, per output
     - The output has a grant or a flit in S2
   * - Output register, per output
     - A flit enters or leaves it
   * - VC ownership in the allocator, per input
     - The input wins a VC or moves a flit
   * - Round-robin pointer, per arbiter
     - The arbiter grants
   * - Vertical link data path
     - The router clock runs or the link has work

Power sequence
~~~~~~~~~~~~~~

``bn_pwr`` runs one sequence per tile. The reported ``PWR_STATE`` is given
for each step.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Step
     - Reported
     - Router domain and exit
   * - ACTIVE
     - Active
     - Clocked. To GATED at the ``GATE_THRESHOLD``-th idle cycle, or to
       DRAIN at the ``OFF_THRESHOLD``-th when that comes first
   * - GATED
     - Clock-gated
     - Clock stopped, enabled in any cycle with an arrival. Back to ACTIVE
       on any wake, arrival or loss of idle. To DRAIN at the
       ``OFF_THRESHOLD``-th idle cycle
   * - DRAIN
     - Clock-gated
     - ``sleep_o`` raised. Back to ACTIVE as from GATED. To ISOLATE once
       every neighbor has acknowledged
   * - ISOLATE
     - Off
     - Clamps on and clock stopped for one cycle. Back to ACTIVE on a wake
   * - OFF_REQ, OFF
     - Off
     - ``pctl_off_req`` high. The router domain is held in reset as the
       simulation model of lost power. A wake seen in OFF_REQ is kept
   * - POWER_UP
     - Waking
     - ``pctl_off_req`` low until ``pctl_off_ack`` falls
   * - RESET
     - Waking
     - Router domain reset for 8 cycles with the clock running, as a warm
       reset: inputs owe no credits and output credit counters start full,
       because every credit was home when the router went down
   * - WAKE
     - Waking
     - Clamps off and ``sleep_o`` low. Until the router is ready toward its
       NIs

Every tile reset starts the sequence at POWER_UP with ``pctl_off_req`` low,
so a reset that finds the router powered down waits for power before the
router domain reset. The NIs return no credit until the router's ``alive``
is high, so none is lost while the router is still in reset. DRAIN waits for the neighbor acknowledgement, which is
not wired yet, so a router that reaches ``OFF_THRESHOLD`` stays clock-gated
in DRAIN until it is woken.

Wake path
~~~~~~~~~

A head flit written at LT raises ``wake`` toward its chosen output in the
next cycle, which reaches the next router two cycles before the flit. The
NIs wake the router while a request or a slice response is waiting at their
AXI ports. ``bn_pwr`` also counts any flit, cost entry or credit reaching
the router as an arrival, turns the clock on for that cycle, and returns to
ACTIVE, so lookahead wakes only matter for the power-off path. Across the
bond the one-cycle wake is held for three cycles so that the far clock
samples it at any phase.

Power controller ports
~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``bn_pwr``
   :header-rows: 1
   :widths: 22 8 8 62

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
     - The router domain is out of reset and ready toward the NIs
   * - ``quiet_i``
     - in
     - 1
     - Every neighbor has acknowledged that it will send nothing more
   * - ``router_en_o``
     - out
     - 1
     - Enable of the router clock gate
   * - ``router_rst_n_o``
     - out
     - 1
     - Router domain reset for power-up (active low, ANDed with ``rst_n``)
   * - ``warm_o``
     - out
     - 1
     - The router domain reset follows a power-off, so credits restart
       home instead of being advertised again
   * - ``iso_o``
     - out
     - 1
     - Isolation of the router domain outputs
   * - ``sleep_o``
     - out
     - 1
     - Power-off in progress or router not yet back; neighbors hold
       traffic toward this router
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

Registers (not yet built)
-------------------------

``bn_csr`` will be one APB4 subordinate per tier, holding the modes, cost
and power settings, the injection hold, the tier status and the counters
listed in the Interface Specification, section Registers. Until it is built,
the APB port answers every transfer with PSLVERR, and ``bn_tier`` drives the
routers with the documented reset values, which select XYZ routing and
buffer-level selection. The C header ``include/bn_noc_regs.h`` already
carries the planned map.
