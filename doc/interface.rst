Bastnasite-NoC Interface Specification
======================================

Bastnasite-NoC connects 64 tiles, arranged as a 4x4x4 mesh over four stacked
dies, through seven-port wormhole routers. One die is a tier (``bn_tier``),
and four tiers wired through their bond ports make the network (``bn_noc``).
Each tile presents one AXI4 subordinate port for its initiator and one AXI4
manager port for its SRAM slice. This document specifies everything that can
be seen at those ports, at the register port and at the bond, so that you can
write a reference model and tests without reading the RTL.

All widths and constants below come from ``bn_pkg``. Where a field is
written as a range, the left number is the most significant bit.

Parameters and constants
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Name
     - Default
     - Meaning
   * - ``MESH_X``, ``MESH_Y``, ``MESH_Z``
     - 4, 4, 4
     - Mesh size, 2 to 4 in each dimension. The formal proofs use
       2x2x2.
   * - ``MAP_BASE``
     - ``0x8000_0000``
     - Base of the mapped address window. It must be aligned to 64 MiB.
   * - ``NUM_VCS``
     - 4
     - Virtual channels per link (REQ0, REQ1, RSP0, RSP1).
   * - ``DEPTH_HORIZ``
     - 5
     - Flits per VC at an East, West, North or South input.
   * - ``DEPTH_VERT``
     - 8
     - Flits per VC at an Up or Down input.
   * - ``DEPTH_LOCAL``
     - 5
     - Flits per VC at each half of the router's Local input.
   * - ``DEPTH_EJECT``
     - 5
     - Flits per VC at each NI's ejection buffer.
   * - ``READ_SLOTS``, ``WRITE_SLOTS``
     - 32, 32
     - Outstanding reads and writes per initiator port.
   * - ``MAX_BEATS``
     - 8
     - Longest burst carried over the network (AxLEN 0 to 7).
   * - ``EPOCH_W``
     - 4
     - Width of the initiator epoch.
   * - ``RST_LEAD``
     - 8
     - Cycles by which the link reset leads the core reset.
   * - ``QUIET_CYCLES``
     - 16
     - Cycles the network must stay quiet before recovery ends.
   * - ``VLINK_FIFO_DEPTH``
     - 8
     - Entries in each vertical crossing FIFO.

Coordinates and node numbers
----------------------------

A node is addressed by its coordinates x (column), y (row) and z (plane, also
the tier). z = 0 is the bottom tier of the stack. The node number is the six
bit value {z, y, x}, so node n = 16z + 4y + x in the default mesh. Within a
tier the tile index is t = 4y + x.

The router ports and their directions are fixed as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - ``port_e`` value
     - Direction
   * - Local
     - 0
     - to and from the tile's two NIs
   * - East
     - 1
     - +x
   * - West
     - 2
     - -x
   * - North
     - 3
     - +y
   * - South
     - 4
     - -y
   * - Up
     - 5
     - +z (next tier up)
   * - Down
     - 6
     - -z (next tier down)

A port mask (``port_mask_t``, 7 bits) has bit p set for port p.

Top-level ports
---------------

The tier (bn_tier)
~~~~~~~~~~~~~~~~~~

``bn_tier`` has flat ports only. Per-tile signals are packed arrays indexed by
tile t = y * MESH_X + x, with T = MESH_X * MESH_Y (16 by default). A signal
written as ``[T-1:0][W-1:0]`` places tile t at bits ``[t*W + W-1 : t*W]`` of
the flattened vector.

.. list-table:: Clock, reset and strap
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Tier clock, 400 MHz. Tier clocks share frequency but not phase.
   * - ``por_n``
     - in
     - 1
     - Power-on reset, active low, asynchronous. Implies ``rst_n``.
   * - ``rst_n``
     - in
     - 1
     - Functional reset, active low, asynchronous.
   * - ``tier_id``
     - in
     - 2
     - Strap giving this tier's z coordinate. Must be static. It also
       tells the tier whether the stack has a tier above and below it. It
       may change only while ``por_n`` is asserted, and it is not timed.

.. list-table:: Initiator ports (AXI4 subordinate, one per tile)
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_awvalid``, ``s_awready``
     - in, out
     - [T-1:0]
     - Write address handshake
   * - ``s_awid``
     - in
     - [T-1:0][3:0]
     - AWID
   * - ``s_awaddr``
     - in
     - [T-1:0][31:0]
     - AWADDR
   * - ``s_awlen``
     - in
     - [T-1:0][7:0]
     - AWLEN (0 to 7 carried, larger answered SLVERR)
   * - ``s_awsize``
     - in
     - [T-1:0][2:0]
     - AWSIZE (at most 5, 32 bytes)
   * - ``s_awburst``
     - in
     - [T-1:0][1:0]
     - AWBURST
   * - ``s_awlock``
     - in
     - [T-1:0]
     - AWLOCK
   * - ``s_awcache``
     - in
     - [T-1:0][3:0]
     - AWCACHE
   * - ``s_awprot``
     - in
     - [T-1:0][2:0]
     - AWPROT
   * - ``s_awqos``
     - in
     - [T-1:0][3:0]
     - AWQOS
   * - ``s_wvalid``, ``s_wready``
     - in, out
     - [T-1:0]
     - Write data handshake
   * - ``s_wdata``
     - in
     - [T-1:0][255:0]
     - WDATA
   * - ``s_wstrb``
     - in
     - [T-1:0][31:0]
     - WSTRB
   * - ``s_wlast``
     - in
     - [T-1:0]
     - WLAST
   * - ``s_bvalid``, ``s_bready``
     - out, in
     - [T-1:0]
     - Write response handshake
   * - ``s_bid``
     - out
     - [T-1:0][3:0]
     - BID
   * - ``s_bresp``
     - out
     - [T-1:0][1:0]
     - BRESP
   * - ``s_arvalid``, ``s_arready``
     - in, out
     - [T-1:0]
     - Read address handshake
   * - ``s_arid``, ``s_araddr``, ``s_arlen``, ``s_arsize``, ``s_arburst``,
       ``s_arlock``, ``s_arcache``, ``s_arprot``, ``s_arqos``
     - in
     - as the AW fields
     - Read address fields
   * - ``s_rvalid``, ``s_rready``
     - out, in
     - [T-1:0]
     - Read data handshake
   * - ``s_rid``
     - out
     - [T-1:0][3:0]
     - RID
   * - ``s_rdata``
     - out
     - [T-1:0][255:0]
     - RDATA
   * - ``s_rresp``
     - out
     - [T-1:0][1:0]
     - RRESP
   * - ``s_rlast``
     - out
     - [T-1:0]
     - RLAST

The slice ports (AXI4 manager, one per tile) carry the same signals with the
prefix ``m_`` and the opposite directions (``m_awvalid`` out, ``m_awready``
in, and so on). ``m_awid`` and ``m_arid`` are always driven 0, and
``m_awlock`` and ``m_arlock`` are always driven 0.

.. list-table:: Register port (APB4, one per tier)
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - Byte address within the 4 KiB register block
   * - ``pwdata``
     - in
     - 32
     - Write data
   * - ``pstrb``
     - in
     - 4
     - Write strobes
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     - Read data
   * - ``pready``
     - out
     - 1
     - Transfer done
   * - ``pslverr``
     - out
     - 1
     - Transfer error

.. list-table:: Power controller and bond
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``pctl_off_req``
     - out
     - [T-1:0]
     - Request to remove power from tile t's router domain
   * - ``pctl_off_ack``
     - in
     - [T-1:0]
     - Power controller's acknowledge
   * - ``bond_up_fwd_o``
     - out
     - [T-1:0][315:0]
     - ``bond_fwd_t`` toward the tile above (flits going up)
   * - ``bond_up_bwd_i``
     - in
     - [T-1:0][21:0]
     - ``bond_bwd_t`` from the tile above for that channel
   * - ``bond_up_fwd_i``
     - in
     - [T-1:0][315:0]
     - ``bond_fwd_t`` from the tile above (flits coming down)
   * - ``bond_up_bwd_o``
     - out
     - [T-1:0][21:0]
     - ``bond_bwd_t`` back to the tile above for that channel
   * - ``bond_down_fwd_o``, ``bond_down_bwd_i``, ``bond_down_fwd_i``,
       ``bond_down_bwd_o``
     - as above
     - as above
     - The same four toward the tile below
   * - ``bond_up_tier_o``, ``bond_down_tier_o``
     - out
     - [4:0]
     - ``bond_tier_t`` status toward the tier above and below
   * - ``bond_up_tier_i``, ``bond_down_tier_i``
     - in
     - [4:0]
     - ``bond_tier_t`` status from the tier above and below

Tiers are stacked by wiring tier k's ``bond_up_*_o`` to tier k+1's
``bond_down_*_i`` and tier k+1's ``bond_down_*_o`` to tier k's
``bond_up_*_i``. The top tier's up inputs and the bottom tier's down inputs
must be tied to zero. A vertical link whose bond inputs read all zero for
255 cycles (every field except the FIFO entry) takes that side as a mesh
edge (``bn_vlink`` reports it on ``edge_o``). The link stays down while the
bond reads all zero, and after those 255 cycles it answers the router like
an empty receiver. The wait is long because a far tier in reset also reads
as all zero.

The network (bn_noc)
~~~~~~~~~~~~~~~~~~~~

``bn_noc`` instantiates MESH_Z tiers, straps each tier's ``tier_id`` to its
z, and wires the bond as above. Its ports are those of ``bn_tier`` with these
changes:

* ``clk``, ``por_n`` and ``rst_n`` are ``[Z-1:0]``, one per tier.
* Every AXI port is indexed by node number n = z*X*Y + y*X + x over
  N = X*Y*Z nodes (``[N-1:0]`` and ``[N-1:0][W-1:0]``).
* Every APB signal is ``[Z-1:0]`` or ``[Z-1:0][W-1:0]``, one port per tier.
* ``pctl_off_req`` and ``pctl_off_ack`` are ``[N-1:0]``.
* The bond ports are internal.

Bond bundles
~~~~~~~~~~~~

.. list-table:: ``bond_fwd_t`` (316 bits, one per tile and direction)
   :header-rows: 1
   :widths: 28 16 56

   * - Field
     - Bits
     - Meaning
   * - ``alive``
     - 315
     - Sender out of reset and its link enabled
   * - ``wake``
     - 314
     - Wake request toward the receiver's router
   * - ``sleep``
     - 313
     - Sender's router asks to power off, is off or is waking (section
       Neighbor handshake)
   * - ``wptr_gray``
     - 312:309
     - Gray-coded write pointer of the crossing FIFO
   * - ``entry.flit_valid``
     - 308
     - The entry carries a flit
   * - ``entry.vc``
     - 307:306
     - VC of the flit
   * - ``entry.flit.head``
     - 305
     - Head flag
   * - ``entry.flit.tail``
     - 304
     - Tail flag
   * - ``entry.flit.poison``
     - 303
     - Poison flag
   * - ``entry.flit.side``
     - 302:271
     - Side field
   * - ``entry.flit.payload``
     - 270:15
     - Payload
   * - ``entry.cost.valid``
     - 14
     - The entry carries a cost update
   * - ``entry.cost.dst``
     - 13:8
     - Destination node of the cost entry
   * - ``entry.cost.value``
     - 7:0
     - Cost-to-go value

``fwd.entry`` is the FIFO entry selected by the far receiver's read pointer
(``bwd.rptr_gray`` converted to binary). It is stable by the time the
receiver reads it, because the write pointer that announces it has passed
two synchronizer flops. The path from ``bwd_i.rptr_gray`` through the
sender's read multiplexer to ``fwd_o.entry`` is combinational, and together
with the bond wires in both directions it must settle within one cycle of
the reading tier's clock. The tile's SDC has no timing exception for it. The
read pointer arrives 500 ps after the clock and the entry must settle 900 ps
after it, which leaves the sending tile 400 ps for the select.

.. list-table:: ``bond_bwd_t`` (22 bits)
   :header-rows: 1
   :widths: 28 16 56

   * - Field
     - Bits
     - Meaning
   * - ``alive``
     - 21
     - Receiver out of reset and its link enabled
   * - ``hold``
     - 20
     - Receiver's answer to the sender's ``sleep`` (section Neighbor
       handshake)
   * - ``rptr_gray``
     - 19:16
     - Gray-coded read pointer of the crossing FIFO
   * - ``credit_gray[3]``
     - 15:12
     - Gray-coded count of RSP1 credits returned, modulo 16
   * - ``credit_gray[2]``
     - 11:8
     - RSP0 credits
   * - ``credit_gray[1]``
     - 7:4
     - REQ1 credits
   * - ``credit_gray[0]``
     - 3:0
     - REQ0 credits

.. list-table:: ``bond_tier_t`` (5 bits, one per tier and direction)
   :header-rows: 1
   :widths: 28 16 56

   * - Field
     - Bits
     - Meaning
   * - ``in_reset``
     - 4
     - The sending tier is in its link reset, or some tier beyond it is in
       reset. A rising edge puts the receiving tier into recovery.
   * - ``busy``
     - 3
     - Some tier on this side is not quiet: it is in reset, or its own
       tiles are not all idle and held. A tier is held while it is in
       recovery, while its ``HOLD.INJECT`` is set, or while the stack does
       not agree on its mode (``STATUS.MODE_HOLD``), so a tier that
       software has held and drained counts as quiet and
       ``STATUS.ALL_HELD_IDLE`` can rise for a mode change.
   * - ``held_busy``
     - 2
     - Some tier on this side has left recovery. A rising edge makes the
       receiving tier leave recovery too.
   * - ``mode``
     - 1:0
     - The routing mode (``route_mode_e``) that the sending tier and every
       tier beyond it know and agree on, or 3 when one of them does not
       know its mode or two of them differ. See section Resets.

"This side" means the sending tier and every tier beyond it, away from the
receiver. Each tier merges its own status with what it receives from the
other side before passing it on, so the bottom and top tiers see the whole
stack. A tier in its link reset sends ``in_reset`` and ``busy`` high and
``held_busy`` low. A tier takes a rising ``held_busy`` as a neighbor
leaving recovery, and passes that side's ``held_busy`` on, only after it has
read that side's ``held_busy`` low since its own reset and since it last saw
``in_reset`` from either side. It never leaves recovery while it sees
``in_reset`` from either side, and a reset event restarts its quiet count.
All bond inputs are asynchronous to
the receiving tier and pass through two-flop synchronizers.

Flits and packets
-----------------

Flit
~~~~

A flit (``flit_t``, 291 bits) is carried with a 2-bit VC number.

.. list-table:: ``flit_t``
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - Bits
     - Meaning
   * - ``head``
     - 290
     - First flit of a packet. Its payload is the header.
   * - ``tail``
     - 289
     - Last flit of a packet. A one-flit packet has head and tail set.
   * - ``poison``
     - 288
     - The packet was cut by a link going down. Only ever set on a tail.
   * - ``side``
     - 287:256
     - WSTRB on write data flits, RRESP in bits 1:0 on read data flits,
       otherwise 0
   * - ``payload``
     - 255:0
     - Header (head flit) or one 256-bit data beat

Header
~~~~~~

The head flit's payload is an ``hdr_t``.

.. list-table:: ``hdr_t`` (in the head flit's payload)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``rsvd``
     - 255:97
     - Zero
   * - ``resp``
     - 96:95
     - BRESP on a write response, 0 (OKAY) otherwise. A read response
       carries its codes per beat in the data flits' ``side``.
   * - ``lock``
     - 94
     - AxLOCK of the request
   * - ``qos``
     - 93:90
     - AxQOS
   * - ``prot``
     - 89:87
     - AxPROT
   * - ``cache``
     - 86:83
     - AxCACHE
   * - ``burst``
     - 82:81
     - AxBURST
   * - ``size``
     - 80:78
     - AxSIZE
   * - ``len``
     - 77:70
     - AxLEN (0 to 7 on the network)
   * - ``addr``
     - 69:38
     - Full AxADDR
   * - ``id``
     - 37:34
     - AxID
   * - ``epoch``
     - 33:30
     - Initiator epoch at injection
   * - ``tag``
     - 29:25
     - Initiator slot index
   * - ``ordered``
     - 24
     - 1 on write requests, which always take the fixed pick
   * - ``pick``
     - 23:21
     - Fixed pick for the router the flit is about to enter
   * - ``adm``
     - 20:14
     - Admissible set for that router, a port mask
   * - ``src``
     - 13:8
     - Source node
   * - ``dst``
     - 7:2
     - Destination node
   * - ``ptype``
     - 1:0
     - Packet type (``pkt_e``)

Packets
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 14 56

   * - Packet
     - ``ptype``
     - VC
     - Flits
   * - Read request
     - 0
     - REQ1
     - 1 (head and tail)
   * - Write request
     - 1
     - REQ0
     - Head, then len+1 data flits (payload WDATA, side WSTRB)
   * - Read response
     - 2
     - RSP0 or RSP1
     - Head, then len+1 data flits (payload RDATA, side[1:0] RRESP)
   * - Write response
     - 3
     - RSP0 or RSP1
     - 1 (head and tail, ``resp`` = BRESP)

A response copies ``id``, ``tag``, ``epoch``, ``addr``, ``len``, ``size`` and
``burst`` from its request, and sets ``dst`` to the request's ``src`` and
``src`` to the target node. Its ``ordered`` is 0. Its ``lock``, ``qos``,
``prot`` and ``cache`` carry no meaning and receivers ignore them. ``adm``
and ``pick`` are rewritten at every hop.

VC numbers are REQ0 = 0, REQ1 = 1, RSP0 = 2 and RSP1 = 3, and the class of a
VC is its bit 1. Reads and writes never share a request VC. A response may
use either response VC, and the choice is free.

A packet is injected only when all its flits are present in the NI that
injects it. Flits of one packet are contiguous on their VC, and flits of
different VCs may interleave on a link.

Link protocol
-------------

Routers and NIs talk through ``bn_link_if``, and vertical links extend the
same protocol across the bond. You need this section for the unit
testbenches and for link monitors in the top-level testbench.

Flit transfer and credits
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: ``bn_link_if``
   :header-rows: 1
   :widths: 16 14 12 58

   * - Signal
     - From
     - Width
     - Meaning
   * - ``valid``
     - sender
     - 1
     - A flit is captured at this clock edge
   * - ``vc``
     - sender
     - 2
     - VC of the flit
   * - ``flit``
     - sender
     - 291
     - The flit
   * - ``cost``
     - sender
     - 15
     - Cost sideband entry (``cost_msg_t``), meaningful when ``cost.valid``
   * - ``wake``
     - sender
     - 1
     - Wake request toward the receiver
   * - ``alive``
     - sender
     - 1
     - Sender out of reset and its link up
   * - ``sleep``
     - sender
     - 1
     - Sender's router asks to power off, is off or is waking
   * - ``credit``
     - receiver
     - 4
     - ``credit[v]`` returns one slot of VC v in this cycle
   * - ``ready``
     - receiver
     - 1
     - Receiver out of reset and its link up
   * - ``hold``
     - receiver
     - 1
     - Receiver's answer to the sender's ``sleep``

The tile's flat link ports carry the same fields as ``link_fwd_t`` (``valid``
to ``alive``, then ``sleep``) and ``link_bwd_t`` (``credit``, ``ready``,
``hold``).

There is no backpressure signal. A sender sends a flit on VC v only when it
holds a credit for v, and spends the credit in the same cycle. At most one
flit crosses a link per cycle. The receiver returns a credit through a
register once the slot is free, and the sender adds it in the cycle it
arrives. A credit counter never exceeds the receiver's depth for that VC, and
the sum of the sender's credits, the flits in flight, the flits held by the
receiver and the credits in flight equals the depth at every clock edge once
the link is up.

At the router's Up and Down ports the vertical link stands in for the far
receiver, and two differences follow from the session rules below. After the
far tier resets, the router's count plus the credits that the link still has
to restore from the new session equals the depth. At the start of a session
the link may send as many flits as the router's kept count before the
matching credits arrive from the far end. The Up and Down inputs also return
their credits without the register, and the Up and Down outputs can spend a
credit in the cycle it arrives, to keep the vertical credit loop short.

Every sender's credit counters reset to zero. After a reset the receiver
returns one credit per VC per cycle until it has advertised every free
slot, and keeps a per-VC count of slots not yet advertised for this. A
sender therefore cannot send in the first cycle after reset. A test may rely
on the count of credits that arrive, never on the cycle in which the last
one arrives.

Output VC reuse is not atomic. An output VC is free for the next packet once
the tail of the previous one has been sent, so a downstream VC can hold one
packet's tail and the next packet's head.

Vertical links
~~~~~~~~~~~~~~

A vertical link joins a tile's Up port to the Down port of the tile above.
Each direction has its own ``bond_fwd_t`` and ``bond_bwd_t``. The sender
keeps an 8-entry crossing FIFO on its own clock, and the receiver reads it on
its clock through gray-coded pointers and two-flop synchronizers. A FIFO
entry can carry a flit, a cost entry or both. Credits return as per-VC gray
counts (modulo 16) that the sender synchronizes and compares with its own
count of credits received.

The tier clocks share one frequency at any phase, and a slow drift is
allowed. The target for the vertical credit loop is at most eight cycles,
which eight flits per VC cover. The FIFO never overflows (an assertion
checks this).

Link bring-up and link down
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only a vertical link can go down while its tier runs. Each end runs the link
in sessions, and the router's flits never see a session end: toward the
router, ``bn_vlink`` is a receiver and sender that are up whenever its tier
is out of link reset. Only the ``alive`` flag it gives the router follows
the session, so the router can resend its cost table. A session starts in the same way after every reset and,
later, every wake:

1. The end holds ``alive`` low for at least 12 cycles. After 8 of them it
   returns its write pointer, read pointer and credit counts to zero, when
   the far end has stopped reading them.
2. It raises ``alive`` once its link reset is released, it has seen the far
   ``alive`` low, and its router input has advertised its full depth to the
   link since the last core reset. An end leaving reset counts the far
   ``alive`` as already seen low, because the far end saw this end's
   ``alive`` fall and cleared long before this end's reset ends.
3. The link is up when each end has seen the other's ``alive`` through its
   synchronizer.
4. The receiver lends the far sender one credit per VC per cycle for the
   router input slots it holds, and from then on one for each slot the
   router frees. It never waits for its VCs to empty, because flits already
   buffered drain into a running network on their own, and it does not wait
   for every poisoned tail. A VC with a cut packet lends no credit until the
   packet's poisoned tail has been placed.
5. Cost tables are resent in full in both directions, and flits flow as
   credits arrive.

A session ends when either end enters reset. The tier drives its link reset
(``rst_link_n``) first, which drops ``alive`` and stops FIFO writes at the
next clock edge, so a flit or cost entry that a router presents in the first
cycle of the link reset may be lost with the session. The core reset
follows ``RST_LEAD`` cycles later, when the far end has already seen
``alive`` low. This staging keeps a stale FIFO entry from being read into a
running tier.

When an end sees its partner's ``alive`` fall:

* The receiver stops reading the FIFO. It closes every packet it had begun
  passing to the router with a poisoned tail, on each VC as soon as that VC
  has a free input slot, so every VC downstream is released.
* The sender drops every flit that the router sends while the link is down,
  and the rest of any packet cut by the session end, and returns their
  credits to the router. Once it has dropped a head, it drops every flit of
  that packet up to its tail, even if the link comes up in between. The router keeps its output credit count across
  the session end. The first credits of the new session, as many as the
  router still holds, back that count and are not passed on to the router.

The flits lost in this way are bounded by the credits that the router still
held plus the rest of one cut packet per VC. A session ends only with a
reset event, so the recovery of the whole network (section Recovery) aborts
the transactions they belong to. A poisoned tail carries no data. How the
NIs complete a packet closed by one is given in section Errors.

Within one tier all links reset together. A tier's edge ports are tied off,
never appear in an admissible set, and report no traffic.

Address map
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Address bits
     - Meaning
   * - ``addr[31:26]``
     - Must equal ``MAP_BASE[31:26]``, otherwise unmapped
   * - ``addr[25:24]``
     - z of the target node
   * - ``addr[23:22]``
     - y of the target node
   * - ``addr[21:20]``
     - x of the target node
   * - ``addr[19:0]``
     - Offset within the 1 MiB slice

An address whose window bits differ from ``MAP_BASE``, or whose node
coordinates lie outside ``MESH_X``, ``MESH_Y`` or ``MESH_Z``, is unmapped.
Only the burst's start address is decoded. A legal AXI burst never crosses a
4 KiB boundary, so it never leaves its slice. The slice receives the full
original address, unchanged. A tile can address its own slice, and such
traffic still passes through its router's Local port.

AXI behavior
------------

Initiator port
~~~~~~~~~~~~~~

Each initiator port accepts one AR, one AW and one W beat per cycle, and
returns up to one R beat and one B response per cycle. Responses reach the
NI over the router's Local link at one flit per cycle, and a read response
of len+1 beats is len+2 flits long. A sustained stream of reads of len+1
beats therefore returns len+1 beats in len+2 cycles (8 beats in 9 cycles for
eight-beat bursts, 1 in 2 for single beats), and write responses take their
share of the same link. Beats already held in the NI can be returned in
consecutive cycles.

* A request takes a slot of its kind (32 for reads, 32 for writes) when it is
  accepted, including one that the NI answers itself. The slot is freed
  when the last R beat or the B of the transaction is handshaked, and a new
  request can take it from the next cycle, not in the cycle of that
  handshake. ``s_arready`` or ``s_awready`` is low while no slot of that
  kind is free, so at most 32 reads and 32 writes are outstanding.
  ``s_awready`` can also be low with a slot free while the NI's queue of 32
  accepted bursts has not drained.
* ``s_wready`` is low until the cycle after the AW of the burst has been
  accepted. W beats
  belong to accepted AWs in AW order, and the NI counts them from AWLEN
  (AWLEN + 1 beats) and ignores WLAST. A write packet is injected once its
  whole burst is in the NI's write staging buffer, which holds two bursts,
  and write packets are injected in AW order.
* AWSIZE and ARSIZE up to 5 and every burst type are carried to the slice
  unchanged. The NI does not check WRAP lengths or narrow-transfer
  addresses.
* A response is released only when its slot is the oldest outstanding slot
  of its ID and direction. R beats of one ID never interleave. R beats of
  different IDs may interleave, and B responses of different IDs may come in
  any order.
* An exclusive access (AxLOCK = 1) is performed as a normal access and
  completes with the slice's response, OKAY when the slice reports OKAY.
  EXOKAY is never returned.
* Read data and write strobes pass through unchanged. RDATA is 0 on every
  beat that the NI answers itself.

Slice port
~~~~~~~~~~

* ``m_awid`` and ``m_arid`` are 0, so the slice must answer in order. The NI
  ignores ``m_bid`` and ``m_rid``.
* AW and W are driven on independent channels. ``m_wvalid`` may rise before
  ``m_awvalid`` and may wait for it. The slice may hold AWREADY low until it
  sees WVALID.
* AW is issued when a write packet's head arrives, and W beats as its data
  flits arrive. AR is issued for each read request packet.
* ``m_bready`` and ``m_rready`` may be low while the NI's response staging
  buffer (two bursts) is full.
* ``m_awcache``, ``m_awprot``, ``m_awqos`` and the AR equivalents carry the
  initiator's values.

Ordering
~~~~~~~~

The following are guaranteed. Where requests meet on one address or one
resource and no rule below applies, the order is free and a test must accept
every outcome.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Outcome
   * - Responses of one ID and direction at one initiator
     - Returned in request order, whatever their targets
   * - Writes of one ID from one initiator to one target
     - Arrive at the slice in AW order and are performed in that order
       (they take the fixed path on REQ0)
   * - Writes of different IDs from one initiator to one target
     - Order at the slice is free
   * - Reads of one ID from one initiator to one target
     - Order at the slice is free (reads route adaptively)
   * - A read and a write, any IDs, any initiators
     - Not ordered with each other. A read racing a write to the same
       address may return the old or the new value of each byte.
   * - Writes from different initiators to one address
     - The final value is the one performed last at the slice port
   * - A read issued after the B of a write to the same address was
       received (OKAY)
     - Returns that write's data or a later write's
   * - Write of one initiator to two targets, same ID
     - B responses in order. When each is performed is free.

A write that completes with OKAY was performed at the slice before its B
response reached the initiator.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Unmapped address, any AxLEN
     - DECERR from the NI, with no network traffic. A read gets len+1 R beats
       with RRESP DECERR and RLAST on the last. A write has all its W beats
       accepted and then one B with DECERR.
   * - AxLEN > 7, mapped address
     - SLVERR from the NI, in the same way as DECERR
   * - Slice SLVERR or DECERR
     - Passed through, per beat for reads, as BRESP for writes
   * - Exclusive access
     - Performed as a normal access, response OKAY (or the slice's error)
   * - Write closed by a poisoned tail
     - The target NI completes the burst toward the slice with zero-strobe,
       zero-data beats, WLAST on the last, and returns the slice's BRESP.
       A link goes down only with a reset event, which has already advanced
       the initiator's epoch, so the initiator normally discards this
       response as stale.
   * - Read response closed by a poisoned tail, current epoch
     - Beats that arrived keep their data and response, the rest SLVERR
       with RDATA 0
   * - Response with a stale epoch
     - Discarded and counted. Its slot was already aborted.
   * - Transaction aborted by a reset event
     - SLVERR, after the network is quiet (see recovery)

An error that the NI generates takes its place in ID order exactly like a
response from the network, so a DECERR for a new request waits behind older
outstanding requests of the same ID and direction.

Resets
------

Reset inputs
~~~~~~~~~~~~

Each tier has ``por_n`` and ``rst_n``. Both are asynchronous at the pin.
Each pin passes through a synchronizer of its own, two flops with no
asynchronous clear, and nothing else in the tier sees the pins. ``por_n``
implies ``rst_n``. The tier's reset sequencer drives the link reset first
and the core reset exactly ``RST_LEAD`` cycles later, and releases both
together. Every AXI and APB port of the tier closes with the link reset and
opens when both resets have ended.

The edges below are counted from a change of the pin, and edge 1 is the
first rising edge of the tier clock whose setup time the change meets. A
change inside the setup or hold window of an edge can be taken at that
edge or at the next one, so a change that misses the setup time of edge 1
moves every edge in the table one edge later. The figures are for
``RST_LEAD`` = 8.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Edge
   * - Link reset asserted, every AXI and APB port closed
     - 3rd after the fall
   * - Last edge at which an AXI transfer, or an APB transfer without
       error, completes
     - 3rd after the fall (from the 4th on no AXI transfer completes, and
       every APB access phase ends with PSLVERR)
   * - Core reset asserted
     - 11th after the fall (3 + ``RST_LEAD``)
   * - Ports open after ``rst_n``
     - 21st after the fall or 4th after the release, whichever is later
   * - Ports open after ``por_n`` released by edge 10
     - 21st after the fall
   * - Ports open after ``por_n`` released at edge 11 or later
     - 20th after the release

The hold is counted from the closing edge, so the ports of a short pulse
open a fixed number of edges after the fall, and those of a long pulse a
fixed number after the release. The link reset lasts at least
2 x ``RST_LEAD`` + 2 cycles and the core reset at least ``RST_LEAD`` + 2
cycles, however short the pulse. A ``por_n`` release taken at or after the
edge at which the core reset is asserted finds the core in reset and
restarts the hold, which is why the bound after a ``por_n`` release is
longer.

A pulse is sure to be taken when it is low for longer than one clock period
plus the setup and hold time of the synchronizer's first flop, because it
then spans the whole sampling window of one edge. A shorter pulse can be
missed. If it is taken, it gives the full reset described above.

A further fall of either pin while the reset runs extends it and does not
start a new one. The ports open at the latest of the 21st edge after the
first fall, the 4th edge after each ``rst_n`` release, and the 20th edge
after each ``por_n`` release taken at or after the edge at which the core
reset is asserted. This holds for every fall whose 3rd edge comes before
the edge at which the ports would open. A fall whose 3rd edge is that edge
keeps the ports closed and starts a new reset at once. For ``rst_n`` the
core reset then leaves reset for the ``RST_LEAD`` cycles of the new lead,
and the ports open 18 edges later. For ``por_n`` the core stays in reset
and the ports open 20 edges after the release. A fall whose 3rd edge comes
later finds the ports open and starts a new reset.

Integration rule: a tier's ``rst_n`` also resets the AXI initiators and the
SRAM slices attached to that tier. The testbench models this, and a chip must
do the same. These devices must take the pin through a two-flop synchronizer
into a synchronous reset, as the tier does, so that their reset takes effect
at the 3rd edge after the fall, the edge at which the ports close. A device
reset earlier can still see a transfer complete at the 1st to 3rd edge, and
one that restarts a burst there breaks the AXI rules at an open port.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Effect
   * - ``por_n``, all tiers
     - Everything returns to its reset state, including the sticky registers
       and every epoch.
   * - ``rst_n``, all tiers
     - All traffic is lost. Sticky registers and epochs survive.
   * - ``rst_n``, one tier
     - The tier drops every flit and transaction it holds, and its own
       initiators' transactions are dropped with them. Its bond links go
       down and come up again after reset. Every other tier sees the event
       over the bond and recovers. Sticky registers and epochs survive.
   * - ``por_n``, one tier
     - As ``rst_n`` of that tier, and its sticky registers and epochs return
       to their reset values.

While a tier's link or core reset is asserted, no AXI port of that tier
accepts a transfer: every ready output is 0 and every valid output is 0. The
APB port answers every transfer in reset with PSLVERR, changes nothing and
reads 0.
In the first cycle after reset every control flop holds its reset value. An
AXI request presented in that cycle may be accepted, and is then held in its
slot until recovery ends like any other.

The end of a reset is never a recovery entry for the initiator ports it
covers. In the first cycle after the link and core resets of a tier have
both ended, whether they end together or up to two cycles apart, every
initiator port of the tier shows the following:

* It is in recovery, with injection held, and accepts AR, AW and W into free
  slots.
* Its epoch is 0 after ``por_n``. After ``rst_n`` it is the epoch the port
  had when the reset began, plus one if the tier was running then, because
  the tier enters recovery in the link reset's lead while the core is still
  out of reset. It does not change again when the reset ends.
* A request accepted in that cycle is not aborted. It is injected with that
  epoch when recovery ends and completes with the response of its target
  (OKAY from a slice that answers OKAY).

A reset of the router domain alone (section Power states) does not touch
the initiator port, its epoch or its recovery state.

After a lone ``por_n`` the tier's mode must match the running tiers, so the
mode is merged along the stack like the other status bits:

* ``MODE`` reset by ``por_n`` is not known. ``MODE`` becomes known when
  software writes it, when the tier adopts a mode, or when the tier takes
  the reset value.
* Each tier sends toward a neighbor (``bond_tier_t.mode``) its own mode if
  it is known and the tiers on the far side report the same mode or there
  are none. Otherwise it sends 3.
* A tier whose mode is not known adopts the mode that a neighbor reports
  (the upper neighbor's if both report one). A tier that still has no mode
  when it leaves recovery, with 3 from every neighbor, takes the reset
  value. This is what happens after ``por_n`` of every tier.
* A tier holds injection at every initiator port (``STATUS.MODE_HOLD``)
  until its mode is known and every neighbor reports that same mode, that
  is, until every tier of the stack agrees. A tier held this way counts as
  held for recovery and for ``STATUS.ALL_HELD_IDLE``.

A running tier's mode reaches a tier that leaves ``por_n`` within about four
cycles per tier between them, well inside ``QUIET_CYCLES``, so a tier never
takes the reset value while the running tiers agree on a mode. The rule also
covers
a tier reset by ``rst_n`` in the middle of a mode change. Its ``HOLD.INJECT``
clears but its mode differs from a neighbor's, so it stays held until
software has written ``MODE`` in every tier.

Recovery
~~~~~~~~

Every reset event, in this tier or another, puts every tier into recovery,
and every tier leaves recovery only when the whole network is quiet.

1. A tier enters RECOVER when it comes out of its own reset or when it sees
   a reset event from another tier over the bond. A tier already in RECOVER
   that sees a further event stays there and does not advance its epoch
   again, because it has injected nothing since it entered. The reset tier
   enters RECOVER one cycle after the edge at which its ports close
   (section Reset inputs), and a tier d tiers away from it within 3d + 1
   clock periods of that edge. A transaction that an initiator port
   accepted before its tier entered RECOVER, and that has not completed,
   may be aborted. One that it accepts from then on waits behind the hold
   and is not aborted. Every tier sees the event before the reset tier
   leaves reset, because the link reset, which also resets the tier's
   recovery controller, is held for at least 2 x ``RST_LEAD`` cycles.
2. In RECOVER every initiator port holds injection at packet boundaries (a
   packet already partly sent completes). It keeps accepting AXI requests
   into free slots.
3. On entering RECOVER each initiator port advances its epoch (modulo 16)
   and marks every transaction already injected as aborted. The epoch is 0
   after ``por_n``, nothing else resets it, and it changes only on a rising
   edge of the tier's recovery state. A response that
   arrives later with another epoch is discarded and counted as stale. So is
   a response whose slot holds no injected transaction, which is how a tier
   that was reset discards answers to the transactions it dropped. The
   epoch advances in the reset tier too, because it survives ``rst_n``. There
   the edge comes one cycle after the link reset begins, when the tier
   enters RECOVER (step 1), and the end of the reset is not an edge
   (section Reset inputs).
4. The network is quiet when every tier is held and every tile is idle by
   the rule in section Idle count and thresholds (nothing partly injected,
   nothing outstanding at any slice, every credit home in both directions).
   A link that is down while either end asks to sleep counts as idle, so a
   router that is Off does not keep recovery from ending and is not woken
   by it. Requests that wait behind the hold are not in the network and
   count as idle, so an initiator that keeps issuing during recovery cannot
   keep it from ending. A tier leaves RECOVER once the network has been
   quiet for ``QUIET_CYCLES`` cycles, or once a neighbor tier reports that
   it has left RECOVER, so that no tier misses the window.
5. On leaving RECOVER each initiator port answers every aborted transaction
   with SLVERR in ID order and resumes injection.

Every tier leaves RECOVER within ``QUIET_CYCLES`` + 3 x (``MESH_Z`` - 1) + 2
clock periods (27 in the default stack) of the first cycle in which the
network is quiet, that is, in which ``STATUS.HELD`` and ``STATUS.IDLE`` are
both 1 in every tier. With no new request at any port, the network becomes
quiet once every response of an aborted transaction has reached its
initiator port with its credits home, every routed-flit count has decayed to
zero and every cost table has settled (section Cost network).

A write answered SLVERR in this way may have been performed in whole, in
part or not at all, but it is never performed after its response. An
aborted read keeps the beats it received before the abort, with their real
data and response, and these may be returned during recovery. Its remaining
beats are returned with SLVERR and RDATA 0 after recovery ends.

Because every tier holds injection until no old response remains anywhere,
a reused epoch value can never match a stale response.

These rules were model-checked in Murphi before the RTL was written. The
models, their results and what they leave out are described in the
Protocol Models document.

Routing
-------

Modes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Mode
     - Value
     - Rules
   * - Balanced odd-even
     - 0
     - Rules 1 and 2 in odd planes (z odd), rules 4 and 5 in even planes,
       rule 3 in every plane
   * - Conventional odd-even
     - 1
     - Rules 1 and 2 and rule 3 in every plane
   * - XYZ
     - 2
     - Dimension order, x then y then z

Balanced odd-even with cost selection is the reset value of the ``MODE``
register and the normal mode. Conventional odd-even and XYZ, and
buffer-level selection, are run-time modes that software selects at
quiescence (section Registers). The rules follow the odd-even turn
model and its plane-balanced 3D extension (Dahir et al., "Plane-Balanced and
Deadlock-Free Adaptive Routing for 3D Networks-on-Chip", sections 2.2, 3.1
and 3.2).

Turn rules
~~~~~~~~~~

A packet's travel direction into a router is the direction opposite its input
port: a packet that enters through the West port travels East. A turn is a
change from the travel direction to the direction of the output port. A
packet that enters from Local has made no turn. Continuing straight is never
a turn.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Rule
     - Where
     - Forbidden (input port to output port)
   * - 1
     - Odd column (x odd)
     - North to West and South to West turns: input South to output West,
       input North to output West
   * - 2
     - Even column (x even)
     - East to North and East to South turns: input West to output North,
       input West to output South
   * - 3
     - Odd plane (z odd)
     - Any in-plane travel turning Down: input East, West, North or South to
       output Down
   * - 3
     - Even plane (z even)
     - Upward travel turning into the plane: input Down to output East,
       West, North or South
   * - 4
     - Odd row (y odd)
     - West to North and East to North turns: input East to output North,
       input West to output North
   * - 5
     - Even row (y even)
     - South to West and South to East turns: input North to output West,
       input North to output East

Rules 1, 2, 4 and 5 judge only turns within a plane, so a packet entering a
plane from Local, Up or Down is not restricted by them on that hop. Rule 3
applies to vertical turns as written.

Admissible set and fixed pick
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a packet entering router ``node`` through ``in_port`` toward ``dst`` in a
given mode, the admissible set ``adm`` is every minimal direction (one that
reduces the distance to ``dst``) whose turn is legal at ``node`` and from
whose next router a minimal legal path to ``dst`` still exists. It is the
largest such set and is never empty. At the destination it is {Local}.

The fixed pick is the lowest-numbered port in ``adm``, in ``port_e`` order:
Local, East, West, North, South, Up, Down. Local is admissible only at the
destination, where it is the only member. The pick is
always legal and never leads to a dead end. XYZ mode admits exactly one
direction, which is also the pick.

Selection
~~~~~~~~~

Selection happens when a head flit is written into its input VC.

* A write request (``ordered`` = 1), and every packet in XYZ mode, takes the
  fixed pick. Same-ID writes from one initiator to one target therefore
  follow one path on REQ0 and arrive in order.
* In buffer-level selection (``SEL_BUFFER``) a read request or response
  takes the admissible port whose downstream VCs usable by the packet hold
  the most free credits in total (REQ1 for read requests, RSP0 and RSP1 for
  responses). The packet takes the fixed pick when it is one of the ports
  tied for the most credits, and otherwise the lowest-numbered of them.
* In cost selection (``SEL_COST``) it takes the admissible port whose
  neighbor reports the least cost-to-go toward ``dst``, by the rank rule
  below.

Cost selection compares the three axes (x, y and z). Toward ``dst`` each
axis has at most one minimal direction, and the axis costs the copy
``N_p[dst]`` of the neighbor ``p`` in that direction, as held by the router
that selects. An axis with no minimal direction, or whose neighbor is asleep
and not being woken, is worse than any real cost, and two such axes are
equal. An admissible port is beaten when another admissible port lies on a
strictly cheaper axis. Among the admissible ports that are not beaten, the
packet takes the fixed pick when it is one of them and otherwise the
lowest-numbered of them. The rank used is the one held at the start of the
LT cycle.

The route is computed one hop ahead. A head flit carries in ``adm`` and
``pick`` the route for the router it is about to enter. The NIs compute the
first hop's fields with ``in_port`` = Local.

Every route, fixed or adaptive, keeps to the plane's turn rules, so each mode
is deadlock free and mixing fixed and adaptive packets in one class adds no
cycle. A routing model for verification must check, for every node, input
port, destination and mode, that the set is non-empty, minimal, legal and
free of dead ends.

Cost network
------------

Each router keeps a cost-to-go table V of 64 entries of 8 bits, one per
destination, a copy ``N_p`` of the table of each of its six neighbors, and a
rank table for selection. Entries for nodes outside the mesh are never
recomputed or sent.

Update rule
~~~~~~~~~~~

* V[self] = 0. For any other destination d in the mesh,
  V[d] = min(254, c + 1 + min over legal next hops u of N_u[d]), where the
  legal next hops are the admissible set for a packet entering from Local in
  the current mode.
* c is the router's own routed-flit count (8 bits). Each cycle it becomes
  min(``COST_CLAMP``, c + routed - drop), where routed is the number of
  crossbar grants in the previous cycle and drop is
  c >> ``COST_DECAY_SHIFT``, or 1 when that is 0 and c is not. The decay
  therefore reaches zero.
* The value 255 is never computed. It is the copy of a neighbor beyond the
  mesh edge.
* A change of c, or of the mode, makes every entry due for recomputation. An
  entry from neighbor u for destination d makes d due when u lies in a
  minimal direction toward d. A router recomputes one due entry per cycle,
  taking them in round-robin order of destination number.

Sideband
~~~~~~~~

A router sends at most one entry (``cost_msg_t``: ``valid``, ``dst``,
``value``) per cycle, the same entry to all six neighbors. A horizontal link
carries it in its ``cost`` field, and a vertical link in the ``cost`` field
of a FIFO entry, so it reaches the far router after the crossing. The NI
links carry none. A received entry replaces ``N_u[dst]``.

A recomputed entry is due for sending when it differs from S[d], the value
last sent for d, by at least ``COST_HYST`` (a hysteresis of 0 acts as 1). An
entry that differs by less is held back. Held entries are sent once no entry
is due for recomputation and none is in the recompute pipeline, so the
tables settle on exact values and an idle network carries no cost traffic.
Due, held and resent entries share one round-robin pick. A sent entry
carries the current V[d], and S[d] takes that value.

Bring-up and reset
~~~~~~~~~~~~~~~~~~

After reset V[d] and S[d] hold the hop count from the router to d, and
``N_p[d]`` holds the hop count from neighbor p to d (255 beyond the mesh
edge). The rank table holds equal ranks. A neighbor's copy keeps its last
values while that neighbor is asleep or its link is down. Sleep never enters
V and only affects selection.

A link is up when the far router is alive and its input is ready. On a
vertical link this follows the link session. On every rising edge of any of
its links' status the router resends its whole table (every entry in the
mesh) to all neighbors, so each bring-up, after any reset and later after
wake, resends the tables in both directions. A neighbor counts as asleep in
selection as given in section Power states.

Timing
~~~~~~

In an otherwise idle router, an entry that arrives in cycle t changes the
rank from cycle t + 5 and, when it changes V, is offered to the vertical
links in cycle t + 9 and is on the horizontal links in cycle t + 10. A router that has nothing due, held or to resend, whose
pipelines are empty and whose count is zero is idle, and a router counts as
idle only when its cost unit is.

With every c at zero, each table reaches the legal hop count within
64 x diameter cycles (576 in the default mesh) from any contents.

Power states
------------

Each tile's router has its own clock gate and its own power switch. The NIs,
the vertical link state and synchronizers, and the tile's power controller
(``bn_pwr``) stay powered and clocked. The router reads its configuration
from the register block, so it keeps none of its own across power-off.

.. list-table::
   :header-rows: 1
   :widths: 16 10 34 40

   * - State
     - Value
     - Router domain
     - Entered
   * - Active
     - 0
     - Clocked, fine-grained enables
     -
   * - Clock-gated
     - 1
     - Clock stopped, all state kept
     - After ``GATE_THRESHOLD`` idle cycles (default 16), and for the drain
       that starts after ``OFF_THRESHOLD`` idle cycles (default 65,536)
   * - Off
     - 2
     - Isolated, then power removed
     - In the cycle after the commit (section Power-off and abort), with
       isolation on and before ``pctl_off_req`` rises. An abort in that
       cycle returns the router to Active.
   * - Waking
     - 3
     - Powering up, in reset, or bringing links up
     - On a wake request in the Off state, and after any tile reset

A router is idle when its buffers, pipeline and cost work are empty, every
output credit is home (toward both NIs too), and both NIs have nothing to
inject or outstanding at the slice. A router commits to power-off only when
it is idle and every neighbor has acknowledged that it will send nothing
more. A wake aborts the sequence at any point before ``pctl_off_req`` rises,
including a wake in the same cycle as the commit.

The power controller handshake is four-phase:

1. The tile raises ``pctl_off_req`` once the router domain is drained and
   isolated. Configuration is kept in the register block.
2. The controller removes power and raises ``pctl_off_ack``.
3. To wake, the tile lowers ``pctl_off_req``.
4. The controller restores power and lowers ``pctl_off_ack``. The tile then
   resets the router domain, removes isolation and brings up its links.

A waking router brings up only the links to powered neighbors. Links to
neighbors that are off stay down, traffic toward them is held, and the
waking router uses hop-count costs for them until that neighbor wakes. So
only the routers on a packet's path wake. After any reset the router is
brought up by the same wake sequence and the NIs hold until it is awake.

Idle count and thresholds
~~~~~~~~~~~~~~~~~~~~~~~~~

The idle count is the number of consecutive cycles in which the tile is
idle, no wake is raised toward the router and no flit, cost entry or credit
reaches it. Any other cycle sets the count to zero, and so does every state
other than Active and Clock-gated. The router enters Clock-gated at the clock
edge that ends the ``GATE_THRESHOLD``-th such cycle, so with the default of
16 the router is Clock-gated from the 17th idle cycle on, and a read of
``PWR_STATE`` shows it from the 18th. A wake or an
arrival in that cycle keeps the router Active. The count keeps running in
Clock-gated, and the power-off sequence starts when it reaches
``OFF_THRESHOLD``. A threshold of 0 disables its step.

A tile is idle when all of these hold:

* The router's input VCs, pipeline registers and output registers are empty
  and every input has returned all its credits.
* Every output credit is home on every output whose receiver is ready,
  toward both NIs too.
* Each NI has nothing to inject, nothing outstanding at the slice and all
  its credits home in both directions.
* Each vertical link is up with its crossing FIFO read to the end and every
  credit home, or it is down while either end asks to sleep with every
  credit of its router home, or the tile is at the stack end on that side.
  While the session is down nothing is in flight, so the credits that the
  router holds, or that the link keeps for it while it is Off, count as
  home however few they are (none if no session came up since its tier's
  reset), and the next session backs that count.

Waking
~~~~~~

A flit, cost entry or credit that reaches a clock-gated router turns its
clock on in the same cycle, so it is captured at the edge that ends that
cycle, and the router is Active from the next cycle. No flit is lost and a
clock-gated router adds no cycle to the first flit, against a limit of 10.
The router also returns to Active on a wake or when the tile stops being
idle. Wakes come from these sources:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Raised
   * - Neighbor router
     - ``wake`` on the link toward its chosen output, for one cycle, two
       cycles after a head flit is written (LT)
   * - Router across the bond
     - A pulse raised in the cycle after LT, held for 3 cycles on
       ``bond_fwd_t.wake`` and passed through a two-flop synchronizer, so it
       arrives as a pulse of 3 cycles
   * - ``bn_ni_init``
     - While ``s_arvalid`` or ``s_awvalid`` is high, or an accepted request
       waits to be injected and injection is not held
   * - ``bn_ni_tgt``
     - While ``m_rvalid`` or ``m_bvalid`` is high

Both NIs start a packet only while the router's ``ready`` toward them is
high and its ``sleep`` is low, and return ejection credits while its
``alive`` is high. While its ``sleep`` is high they return only the credits
of flits it has sent them (section Neighbor handshake). ``alive`` and
``ready`` are high from the first cycle after the router domain leaves
reset. After any tile reset
the router domain stays in reset for 8 more cycles (10 when the power
controller answers at once) and ``PWR_STATE`` reads Waking until it is
ready.

Vertical links
~~~~~~~~~~~~~~

A vertical link stops the clock of its crossing FIFO, pointers and credit
counters while its router's clock is stopped and the link has nothing to do:
it is up with no FIFO entry to read, no credit to pass or lend and no packet
being cut, or it faces the stack end with every router credit home. Its link
state machine, its synchronizers and the wake flags stay on the tier clock,
so a far write pointer, credit or session change turns the clock on again.
The bond flags are driven as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Driven
   * - ``bond_fwd_t.sleep``
     - ``sleep`` of the sending router (section Neighbor handshake). A
       clock-gated router drives 0
   * - ``bond_bwd_t.hold``
     - ``hold`` of the receiving tile toward the sender
   * - ``bond_fwd_t.wake``
     - As in the wake table above, and held high while a head flit waits
       for the far router

The wake from Off is measured and reported, not targeted.

Neighbor handshake
~~~~~~~~~~~~~~~~~~

Each tile has an always-on domain (``bn_pwr``, both NIs, the link flags below
and the vertical link synchronizers) and a router domain (``bn_router`` with
the vertical link data paths). A clock-gated router keeps all its state and
its links stay up, so gating needs no handshake: an arriving flit, cost entry
or credit enables its own capture and ungates the router. Power-off removes
the router's state, so a router first asks every neighbor and both NIs to
stop sending to it, and goes off only once all of them have answered.

These flags on every link carry the handshake. On a link from X to Y, X asks
and Y answers:

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Flag
     - Driven by
     - Meaning
   * - ``sleep``
     - X
     - X asks to power off, or is off or waking. It rises when X starts to
       drain and falls once X is out of reset with isolation removed, or
       after an abort, in both cases only when every answer reads 1.
   * - ``hold``
     - Y
     - Y answers X's ``sleep``: nothing Y sent toward X is still in flight,
       and Y sends no flit or cost entry toward X until it reads ``sleep`` =
       0 again. Once raised, ``hold`` stays 1 until ``sleep`` falls.
   * - ``wake``
     - X
     - X has traffic that needs Y. It is a level and stays high until the
       traffic moves.
   * - ``alive``, ``ready``
     - X, Y
     - That end's router is powered and out of reset. They fall when the
       router requests power-off and rise when it has been reset after
       power-up.

On horizontal links ``sleep`` travels with ``alive`` from X and ``hold`` with
``ready`` from Y (fields of ``bn_link_if``). On the bond they are
``bond_fwd_t.sleep``, ``bond_fwd_t.wake`` and bit 20 of ``bond_bwd_t``
(``hold``), each through a two-flop synchronizer whose output resets to 0.
The links between a router and its NIs carry the same flags, with the router
as X. The NIs never sleep and drive ``sleep`` = 0. Tied-off edge ports, and a
side with no tier, take no part.

Sleep and hold form a four-phase handshake per link: ``sleep`` rises,
``hold`` rises, ``sleep`` falls, ``hold`` falls. A router raises ``sleep``
only when every ``hold`` toward it reads 0, and lowers it only when every
``hold`` reads 1, even after an abort. This keeps an answer to an earlier
request from being taken for an answer to the next one on the bond, where
the flags cross in separate synchronizers.

A neighbor that reads ``sleep`` = 1 starts no new packet and sends no cost
entry toward the sleeper. It finishes a packet already partly sent. It
raises ``hold`` once nothing it sent toward the sleeper is still in flight:
on a horizontal link, nothing sent in that cycle (flit, cost entry or
credit), and on the bond, an empty crossing FIFO as the sender sees it.
Credits already returned need not be home. Head flits for the sleeper wait
in their input VCs, and while one waits the neighbor drives ``wake``.

As a receiver, a neighbor keeps returning to the sleeper the credit of every
flit that the sleeper sent it, also after it has raised ``hold``. It lends
no other slot while it reads ``sleep`` = 1, so the full depth that it owes
after a reset of either end or a link going down waits until ``sleep``
falls. The NIs do the same with their ejection
credits. A router that aborts a drain keeps ``sleep`` high until every
``hold`` reads 1, and this rule lets it finish the packets that it holds in
the meantime, which a neighbor may need before it can raise ``hold``. The
rule cannot break P1, because a router commits only once the credit of
every flit it sent has come home.

Power-off and abort
^^^^^^^^^^^^^^^^^^^

The router is idle when its buffers, pipeline and cost work are empty,
every output credit is home on every link that is up, every input has
advertised its full depth on every link that is up, and both NIs have
nothing to inject and nothing outstanding at the slice.

1. After ``OFF_THRESHOLD`` idle cycles the router raises ``sleep`` (drain).
2. It commits when, in one cycle, it is idle, every ``hold`` reads 1, no
   ``wake`` is high and nothing arrives. It then isolates the router domain
   (isolated outputs read ``valid`` 0, ``credit`` 0, ``cost.valid`` 0 and
   ``wake`` 0) with the clock stopped.
3. One cycle later it raises ``pctl_off_req`` and drops ``alive`` and
   ``ready`` on every link. This is the point of no return. The vertical
   link sessions end as for a reset of that end.
4. A neighbor that sees ``ready`` fall clears its credit counters for that
   output, and one that sees ``alive`` fall marks every slot of that input
   as not yet advertised. On every link that was up in the commit cycle,
   both are at their full values at this point. A neighbor whose router
   domain leaves reset as this router commits sees ``alive`` and ``ready``
   rise and fall again with ``sleep`` = 1. No credit or flit crosses that
   link in either direction, because the neighbor lends nothing to a
   router that reads ``sleep`` = 1 and the isolated router lends nothing,
   so both counts are 0. A clock-gated neighbor ungates for this without
   restarting its idle count.

A wake or arrival in the commit cycle, or a wake in the cycle after it,
aborts the sequence. The router returns to Active at once and keeps
``sleep`` high until every ``hold`` reads 1, then lowers it. Nothing is lost
because nothing was reset and no link went down. A wake seen once
``pctl_off_req`` is high takes effect when ``pctl_off_ack`` has risen.

Wake
^^^^

``wake`` is raised by a router toward the next hop when a head flit is
written into its input VC (one cycle), and for as long as a head flit waits
for an output whose neighbor reads ``sleep`` = 1, holds, or is down. An
initiator NI raises it while a request is present at its AXI port or a
packet waits to be injected, and a target NI while a response waits. A wake
ungates a clock-gated router and starts the power-up of one that is off.
Only routers on a packet's path wake, because selection avoids a neighbor
that reads asleep unless every admissible port does, or the packet takes the
fixed pick.

The power controller handshake is strictly four-phase. The controller raises
``pctl_off_ack`` no later than it begins to remove power, begins only while
``pctl_off_req`` is 1, and lowers ``pctl_off_ack`` only once power is good.
Outside reset, ``bn_pwr`` never lowers ``pctl_off_req`` before the
acknowledge. The tile's core reset returns ``pctl_off_req`` to 0 at any point
of the handshake. It follows the reset pin through the synchronizer and the
sequencer's lead and ends up to 2 x ``RST_LEAD`` cycles after the pin is
released, so the fall can come after the pin has risen. The controller must
take that fall as a request to power up. The tile leaves reset with
``pctl_off_req`` = 0 and waits for ``pctl_off_ack`` = 0.

On power-up the router domain is held in reset for 8 cycles with isolation
on. Isolation is then removed, and ``alive`` and ``ready`` rise on every
link, which they do only after the far end has seen them low (the session
rule on the bond, and the length of the off period on horizontal links).
``sleep`` falls once every ``hold`` reads 1. Each link then comes up on its
own:

* A receiver advertises its free slots, one credit per VC per cycle, only
  while it reads the sender's ``alive`` = 1 and ``sleep`` = 0 (apart from
  the credits of flits the sender has sent, as above).
* A sender uses the link once it reads ``ready`` = 1 and the receiver's
  ``sleep`` = 0. On the bond it also waits for its vertical link to report
  the session up, because the vertical link drops flits sent while it is
  down.
* The whole cost table is resent toward that neighbor, as after every hold
  that ends.

The waking router is Active once every link to a neighbor that reads
``sleep`` = 0 is up. It never waits for a neighbor that is off. Traffic
toward such a neighbor waits and wakes it.

Selection and the cost network
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A neighbor counts as asleep for selection when it read ``sleep`` = 1 or its
link was not up in the previous cycle, unless this router drove ``wake``
toward it in that cycle (it is being woken). Selection therefore sees each of
these changes one cycle after it happens. A clock-gated neighbor is not
asleep. Copies of a sleeping neighbor's table keep their last values, a held
output sends no cost entries, and the full resend when the hold ends
replaces what was skipped. A router that has
just been reset starts its own table, and its copies of neighbors that are
still asleep, at the hop-count values.

Checks for a testbench
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - No.
     - Rule
   * - P1
     - No flit, cost entry or credit reaches a router between its commit
       and the end of its power-up reset.
   * - P2
     - No flit or cost entry is sent toward a router in a cycle in which the
       sender's ``hold`` toward it is 1.
   * - P3
     - ``sleep`` rises only while every ``hold`` toward the router reads 0,
       and falls only while every ``hold`` reads 1.
   * - P4
     - ``pctl_off_req`` rises only while every ``hold`` reads 1, and falls
       only while ``pctl_off_ack`` is 1. Power is removed only while the
       router domain is isolated.
   * - P5
     - After ``alive`` or ``ready`` falls, the far end's credit counters and
       advertised slots for that link restart from zero and full depth, and
       no credit counter exceeds the receiver's depth.
   * - P6
     - Every ``wake`` is followed by the router reaching Active, and the
       waiting flit is delivered. No flit is lost, repeated or reordered on
       its path.

These rules were model-checked in Murphi. The model and what it leaves out
are described in the Protocol Models document.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Segment
     - Measured from, to
     - Bound at zero load
   * - Initiator NI, request
     - AR handshake, or last W beat handshake, to the head flit written
       into the router
     - 4 cycles
   * - Target NI, request
     - Head flit of a write, or the read request flit, arriving at the NI
       to AWVALID or ARVALID at the slice
     - 4 cycles
   * - Target NI, response
     - Last R beat or B handshake at the slice to the head flit written into
       the router
     - 4 cycles
   * - Initiator NI, response
     - Head (write response) or first data flit (read response) arriving at
       the NI to the first R or B valid
     - 4 cycles
   * - Horizontal hop
     - Head flit into one router's input to the next router's input
     - 3 cycles
   * - Vertical hop
     - Head flit into one router's input to the input of the router in the
       next tier, measured in time from the sending tier's edge to the
       receiving tier's edge, at any phase
     - 6 clock periods
   * - Ejection
     - Head flit into the destination router's input to its arrival at
       the NI
     - 3 cycles

Registers
---------

The register block ``bn_csr`` is one APB4 subordinate per tier, 4 KiB, with
32-bit registers on the tier clock. It holds the only copy of the routing
mode, the cost and power settings and the injection hold, and every router
and NI of the tier follows it directly.

Access rules
~~~~~~~~~~~~

* Every transfer completes in its access phase with no wait states
  (``pready`` is always 1). ``prdata`` and ``pslverr`` are 0 outside an
  access phase.
* ``paddr[1:0]`` must be 0 and a write must have ``pstrb`` = 4'hF.
  Otherwise the transfer answers PSLVERR and changes nothing. ``pstrb`` of
  a read and ``pprot`` are ignored.
* An undefined address answers PSLVERR, and a read of it returns 0. The
  offsets of ``ROUTED_FLITS[t]`` and ``SLEEP_CYCLES[t]`` for t of
  ``MESH_X`` x ``MESH_Y`` or more are undefined.
* A write to a read-only register answers PSLVERR.
* Outside reset, a read of a defined register never fails and returns 0 in
  unused bits.
  Unused bits of a write are ignored.
* A transfer of any kind whose access phase ends at an edge at which the
  tier's link or core reset is asserted answers PSLVERR, reads 0 and
  changes nothing. The edge of the access phase decides, not that of the
  setup phase.
* Sticky registers are reset only by ``por_n``. All others are reset by
  ``rst_n`` too, and read their reset value in the first cycle after it.
* Counters wrap at 2^32. Writing any value to a counter clears it. An event
  is counted two cycles after the tile reports it, so after a response is
  seen at the AXI port the matching count may take up to four cycles to
  change. An event that reaches the counter in the cycle of a clearing
  write is lost.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 14 42

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x424E_4F43
     - Block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - Major version [31:16], minor [15:0]
   * - 0x008
     - ``GEOMETRY``
     - RO
     - see fields
     - Mesh size and tier number
   * - 0x010
     - ``MODE``
     - RW, sticky
     - 0x0000_0000
     - Routing and selection mode
   * - 0x014
     - ``HOLD``
     - RW
     - 0x0000_0000
     - Injection hold
   * - 0x020
     - ``COST_CFG``
     - RW, sticky
     - 0x0001_1004
     - Cost decay, clamp and hysteresis
   * - 0x024
     - ``GATE_THRESHOLD``
     - RW, sticky
     - 0x0000_0010
     - Idle cycles before clock gating, [15:0]
   * - 0x028
     - ``OFF_THRESHOLD``
     - RW, sticky
     - 0x0001_0000
     - Idle cycles before power-off, [23:0]
   * - 0x030
     - ``STATUS``
     - RO
     - see fields
     - Tier status, sampled one cycle before the read
   * - 0x034
     - ``PWR_STATE``
     - RO
     - 0x0000_0000
     - Power state of each router, sampled one cycle before the read
   * - 0x040
     - ``DECERR_COUNT``
     - RW1C-any
     - 0
     - Requests that the tier's initiator ports answered with DECERR
       themselves, one per transaction (slice DECERR passed through is not
       counted)
   * - 0x044
     - ``POISON_COUNT``
     - RW1C-any
     - 0
     - Poisoned response flits received by the tier's initiator ports, one
       per cut packet, stale or not
   * - 0x048
     - ``STALE_COUNT``
     - RW1C-any
     - 0
     - Response packets that the tier's initiator ports discarded as stale,
       one per packet
   * - 0x100 + 4t
     - ``ROUTED_FLITS[t]``
     - RW1C-any
     - 0
     - Flits that crossed router t's crossbar, including those it took
       from its NIs and delivered to them (t = 0 to 15)
   * - 0x180 + 4t
     - ``SLEEP_CYCLES[t]``
     - RW1C-any
     - 0
     - Cycles router t spent clock-gated or off

RW1C-any means that the register counts on its own and that a write of any
value clears it.

.. list-table:: Fields
   :header-rows: 1
   :widths: 22 16 10 52

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``GEOMETRY``
     - ``MESH_X``
     - 2:0
     - Mesh size in x
   * -
     - ``MESH_Y``
     - 6:4
     - Mesh size in y
   * -
     - ``MESH_Z``
     - 10:8
     - Mesh size in z
   * -
     - ``TIER``
     - 17:16
     - This tier's z (``tier_id``)
   * - ``MODE``
     - ``ROUTE``
     - 1:0
     - 0 balanced odd-even, 1 conventional odd-even, 2 XYZ. 3 answers
       PSLVERR.
   * -
     - ``SEL``
     - 4
     - 0 cost selection, 1 buffer-level selection
   * - ``HOLD``
     - ``INJECT``
     - 0
     - Hold injection at every initiator port of the tier
   * - ``COST_CFG``
     - ``DECAY_SHIFT``
     - 3:0
     - Decay shift of the routed-flit count (reset 4)
   * -
     - ``CLAMP``
     - 15:8
     - Largest c (reset 16, so a nine-hop path stays below 254)
   * -
     - ``HYST``
     - 23:16
     - Hysteresis threshold (reset 1)
   * - ``GATE_THRESHOLD``
     - ``CYCLES``
     - 15:0
     - 0 disables clock gating. A router that is clock-gated when 0 is
       written stays gated until a wake or an arrival, or until its tile
       stops being idle, and can still go on to power-off.
   * - ``OFF_THRESHOLD``
     - ``CYCLES``
     - 23:0
     - 0 disables power-off
   * - ``STATUS``
     - ``HELD``
     - 0
     - Every initiator port of the tier holds injection, for recovery or
       for ``HOLD.INJECT``, with nothing partly sent
   * -
     - ``IDLE``
     - 1
     - Every router, vertical link and NI of the tier is idle
   * -
     - ``ALL_HELD_IDLE``
     - 2
     - Every tier of the network is held and idle
   * -
     - ``RECOVER``
     - 3
     - The tier is in recovery
   * -
     - ``MODE_HOLD``
     - 4
     - Injection is held because this tier's mode is not known or not
       every tier agrees on it (section Resets)
   * - ``PWR_STATE``
     - ``ROUTER[t]``
     - 2t+1:2t
     - ``pwr_state_e`` of router t

A write to ``MODE`` is accepted only while ``STATUS.ALL_HELD_IDLE`` is 1, and
answers PSLVERR otherwise. The check uses the value of that cycle, which is
the value a read of ``STATUS`` in the next cycle returns. To change the
mode:

1. Set ``HOLD.INJECT`` in every tier.
2. Wait until ``STATUS.ALL_HELD_IDLE`` reads 1.
3. Write ``MODE`` in every tier, with no ``HOLD.INJECT`` cleared in
   between.
4. Clear ``HOLD.INJECT`` in every tier.

Requests that the initiator ports accepted before the change enter the
network in the new mode. Every initiator port stays held for up to 33
cycles after its tier's ``MODE`` changes, and until every tier has the new
mode (``STATUS.MODE_HOLD``). ``ALL_HELD_IDLE`` sees other tiers through the
bond with a delay of at most three cycles per tier, so a tier whose
``HOLD.INJECT`` is cleared early can carry traffic for a few cycles while
another tier still accepts a ``MODE`` write. A ``MODE`` write of the same
value is accepted like any other and changes nothing. Cost and power
settings may be written at any time.

After ``por_n`` of the tier the reset value of ``MODE`` is not known until
the stack has agreed on a mode (section Resets). A read returns the mode the
tier holds at that moment, so 0 until it adopts the running mode. Only
``ROUTE`` is merged along the stack. ``SEL`` keeps its reset value (cost
selection) after a lone ``por_n``, and software that uses buffer-level
selection must write ``MODE`` again in that tier. A mix of selection modes
is legal, because every selection stays inside the admissible set.

The C header ``include/bn_noc_regs.h`` gives the same map for software.
