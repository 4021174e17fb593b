Verification Plan
=================

Every test is written from the Interface Specification by someone who has
not read the RTL, and expected values come from the transaction-level
reference model (``dv/model/bn_ref_pkg.sv``), the routing model written from
the rules (``dv/model/bn_route_model_pkg.sv``), or the testbench's own
scoreboard, never from the design. Only the hardest units have a testbench of
their own. Everything else is checked at the top level.

Running the tests
-----------------

Each testbench has its own folder with ``tb.f``, a top module ``tb_<name>``
and ``tests.txt``, one run per line. ``make test`` runs every line with
Verilator and assertions on, on fixed seeds. A run ends with exactly one
``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>`` line, and a cycle
watchdog fails a run that hangs. Tests listed in ``dv/known_failing.txt`` are
run and reported but do not fail the target, and each of them is also in the
known-issues list.

``make model`` runs the Murphi protocol models outside CI (see the Protocol
Models document).

Acceptance items
----------------

The plan refers to the requirement's acceptance items by these labels.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Label
     - Item
   * - A1
     - All 64 initiators run random AXI4 mixes with backpressure, errors and a
       full-network reset mid-traffic, and a shadow-memory scoreboard sees
       every transaction exactly once, in AXI ID order.
   * - A2
     - Saturation of at least 0.30 flits/cycle/node under uniform traffic in
       balanced mode with cost selection, and the comparison against
       conventional mode with buffer-level selection per pattern.
   * - A3
     - Zero-load latency of at most 3 cycles per horizontal hop, 6 per
       vertical hop and 4 at each NI.
   * - A4
     - Router enables at 5 % load, gating after 2,000 idle cycles, wake
       penalty of at most 10 cycles, no flit lost.
   * - A5
     - Traffic passes across swept and drifting tier phases, including
       exactly half a cycle.
   * - R
     - Each reset alone, in mid-traffic, and an access in the first cycle
       after each reset ends.
   * - I1
     - Every hop minimal and legal, admissible set never empty, no dead end,
       exhaustively for every node, input port and destination.
   * - I2
     - Credits conserved, no flit lost, duplicated or interleaved within a VC.
   * - I3
     - Cost tables converge to the legal hop count within 64 times the
       diameter in an idle network.
   * - C1 to C4
     - The corner cases: wake in the commit cycle (C1), a 9-flit write
       behind saturated reads with a full reorder buffer (C2), cost
       saturation under hotspot load (C3), and a destination whose remaining
       column or row forbids the needed turn (C4).

Unit testbenches
----------------

Route (dv/unit/route)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``route_balanced``
     - Every node, input port and destination in balanced mode against the
       routing model: minimal, legal, non-empty, no dead end, the pick is the
       lowest-numbered member. The channel dependency graph of every
       reachable route has no cycle.
     - I1
   * - ``route_conventional``
     - The same for conventional odd-even
     - I1
   * - ``route_xyz``
     - The same for XYZ, where the set has one member
     - I1
   * - ``route_corner``
     - Named cases where the remaining column or row forbids the turn
     - I1, C4

Allocator (dv/unit/alloc)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``alloc_random``
     - Grants cycle by cycle against a model of the separable allocator,
       class isolation, one grant per input and output
     - I2
   * - ``alloc_fairness``
     - Round robin at both levels under full load
     - I2
   * - ``alloc_starve``
     - A request head that keeps failing VC allocation does not starve the
       response half of the Local port
     - I2

Router (dv/unit/router)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``router_latency``
     - Three cycles per hop for a lone head
     - A3
   * - ``router_stream``
     - One flit a cycle per output, credits conserved
     - I2
   * - ``router_xyz``, ``router_balanced_buffer``,
       ``router_balanced_buffer_odd``, ``router_conventional_buffer``,
       ``router_conventional_buffer_even``, ``router_balanced_cost``
     - Random traffic in each mode and selection, at odd and even nodes.
       Every output is a member of the admissible set, ordered packets take
       the pick, buffer selection takes the most credits, next-hop route
       fields match the routing model, no flit lost or duplicated.
     - I1, I2
   * - ``router_saturated``
     - Full offered load with downstream stalls, no loss, no interleaving
       within a VC
     - I2
   * - ``router_reset_mid``
     - Reset under traffic, every credit counter restarts at zero and is
       refilled
     - I2, R

Vertical link (dv/unit/vlink)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``phase_0``, ``phase_quarter``, ``phase_half``,
       ``phase_three_quarters``, ``phase_lead``, ``phase_lag``
     - Flits and cost entries cross in order at fixed phases, hop of at most
       five cycles (the design target), FIFO never overflows
     - A5, I2
   * - ``load_full``, ``drain_slow``
     - Full load with and without a slow receiver, credits conserved
     - I2
   * - ``drift_forward``, ``drift_back``
     - Slow phase drift in both directions
     - A5
   * - ``loop_0``, ``loop_half``, ``loop_drift``
     - Credit loop of at most eight cycles
     - A5
   * - ``random_init``, ``reset_random_init``
     - Start from random flop contents
     - R
   * - ``reset_low``, ``reset_high``, ``reset_both``,
       ``reset_aligned_low``, ``reset_aligned_high``,
       ``reset_aligned_both``, ``reset_half``, ``reset_drift``
     - Link down and bring-up under load: poisoned tails close open
       packets, the router keeps its credits while the bond counts restart,
       bring-up never waits for empty VCs
     - R, I2
   * - ``skew_traffic``, ``reset_skew_low``, ``reset_skew_high``,
       ``reset_skew_drift``
     - Alive, pointer and data bits arriving a cycle apart. The staged reset
       keeps a stale entry out of the running side.
     - R, I2
   * - ``reset_slow_advert``, ``reset_slow_advert_light``
     - A router input slow to advertise its free slots after reset, under
       heavy and light load
     - R
   * - ``reset_full_input``, ``reset_saturated``
     - Link resets while the receiving router input is full or drains
       slowly
     - R, I2

Initiator NI (dv/unit/ni_init)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``ni_init_latency``
     - Four cycles each way
     - A3
   * - ``ni_init_basic``, ``ni_init_backpressure``
     - Random mixes, per-ID order, packet formats, first-hop route fields
     - A1
   * - ``ni_init_errors``
     - DECERR and len > 7 SLVERR in ID order, W beats consumed
     - A1
   * - ``ni_init_poison``
     - Poisoned read responses and slice errors per beat
     - A1
   * - ``ni_init_full``, ``ni_init_full_stall``
     - 32 reads and 32 writes outstanding, AR and AW stalled while full
     - A1, C2
   * - ``ni_init_recover``, ``ni_init_reset``, ``ni_init_mix``
     - Recovery pulses, resets and their mix: epoch advance, stale
       responses discarded, aborted transactions answered only after recovery
     - R
   * - ``ni_init_hold``
     - Injection hold at packet boundaries
     - R
   * - ``ni_init_small_mesh``
     - Nodes outside a smaller mesh are unmapped
     - A1
   * - ``ni_init_same_target``
     - Two IDs to two targets with delayed responses, per-ID order
     - A1
   * - ``ni_init_por``
     - ``por_n`` among resets and recovery pulses. After ``por_n`` the
       epoch starts again from its power-on value.
     - R

Target NI (dv/unit/ni_tgt)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``ni_tgt_smoke``, ``ni_tgt_random_1`` to ``ni_tgt_random_3``
     - Slice accesses and response packets against the request packets
     - A1
   * - ``ni_tgt_latency``
     - Four cycles each way
     - A3
   * - ``ni_tgt_aw_after_w_1``, ``ni_tgt_aw_after_w_2``
     - A slice that holds AWREADY until WVALID
     - A1
   * - ``ni_tgt_errors``
     - Slice SLVERR and DECERR passed through per beat and on B
     - A1
   * - ``ni_tgt_poison``
     - Writes closed by a poisoned tail finish with zero-strobe beats and
       return the slice's BRESP
     - A1, R
   * - ``ni_tgt_backpressure``, ``ni_tgt_full_rate``
     - Stalls on every channel, and one beat a cycle sustained
     - A1
   * - ``ni_tgt_mode_balanced``, ``ni_tgt_mode_conv``, ``ni_tgt_mode_xyz``
     - Response first-hop route fields in each mode
     - I1
   * - ``ni_tgt_reset``, ``ni_tgt_reset_early``
     - Reset under traffic and early after start, with the slice reset too
     - R

NI pair (dv/unit/ni_pair)
~~~~~~~~~~~~~~~~~~~~~~~~~

Both NIs back to back through router models, with a shadow memory.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``ni_pair_smoke``, ``ni_pair_random_1`` to ``ni_pair_random_3``
     - End-to-end data and order in each mode
     - A1
   * - ``ni_pair_errors``
     - Unmapped, overlong and slice errors
     - A1
   * - ``ni_pair_aw_after_w``, ``ni_pair_backpressure``
     - Slice and link backpressure
     - A1
   * - ``ni_pair_hot_lines``
     - Many accesses to few lines, narrow transfers
     - A1
   * - ``ni_pair_full_rate``
     - Full outstanding counts at one request a cycle
     - A1
   * - ``ni_pair_reset``, ``ni_pair_reset_early``
     - Reset in mid-traffic and soon after start
     - R

Storage wrappers (dv/unit/lib)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lib_macros`` checks the RAM wrappers in their flop and macro shapes
against a reference array.

Recovery controller (dv/unit/recover)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``recover_stack`` joins four ``bn_recover`` instances through their bond
status and drives each tier's quiet input. It runs a staggered power-up, a
tier reset while another tier drains, back-to-back resets and a
full-network reset, and checks that every tier enters recovery, that no
tier leaves while any tier is still busy, and that every tier leaves in the
end (items R and CP-RS-04).

Top-level testbenches
---------------------

Mesh (dv/top/mesh and dv/top/mesh_small)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh testbench runs every node with per-tile AXI traffic generators,
memory slices with random latency and ready backpressure, a bond model with
a phase per tier, and a shadow-memory scoreboard that accepts every outcome
the Interface Specification allows. ``mesh`` builds it at 4x4x4 for the runs
that need all 64 initiators or the longest distances. ``mesh_small`` builds
the same testbench at 2x2x4, which keeps the four tiers at a fraction of the
build and run time, for the per-tier reset and phase runs.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - mesh ``random_s1``, ``random_s3_busy``
     - Random mixes on all initiators, the busy one at full outstanding
       counts with 16 IDs
     - A1
   * - mesh ``random_s2_errors``
     - Slice errors and slices that hold AWREADY until WVALID
     - A1
   * - mesh ``poweron_first_access``
     - Traffic that starts in the first cycle after power-on reset
     - R
   * - mesh ``full_reset``
     - Full-network reset in mid-traffic
     - A1, R
   * - mesh ``latency``
     - Zero-load latency at several distances, up to three hops in x and y
     - A3
   * - mesh_small ``tier_reset_0`` to ``tier_reset_3``, ``tier_por_2``
     - Each tier's ``rst_n`` alone and one tier's ``por_n`` in mid-traffic
     - R
   * - mesh_small ``reset_write_order``
     - A write held at its slice across the reset of a tier between source
       and target is answered SLVERR, and a later write to the same address
       wins
     - R
   * - mesh_small ``reset_stale_read_src``, ``reset_stale_read_dst``
     - An old slice answer never reaches a newer read, for a reset of the
       source tier and of the target tier
     - R
   * - mesh_small ``reset_heavy_reads``
     - Reads between tiers 0 and 2 while tier 1 resets
     - R
   * - mesh_small ``phase_half``, ``phase_sweep``, ``phase_drift``
     - Traffic at half a cycle, at swept phases and drifting
     - A5

Other top-level testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Testbench and test
     - Checks
     - Items
   * - noc ``noc_smoke``
     - A short random mix through ``bn_noc``
     - A1
   * - noc_elab ``noc_elab_2x2x2``, ``noc_elab_2x2x4``
     - The network at 2x2x2 and 2x2x4 with directed writes and reads
       between nodes
     - A1
   * - noc_elab ``first_cycle_2x2x2_phase0``, ``first_cycle_2x2x2_phase3``,
       ``first_cycle_2x2x4_phase0``, ``first_cycle_2x2x4_phase2``,
       ``first_cycle_2x2x4_half``
     - Requests presented in the first cycle after power-on and after each
       tier's ``rst_n``, at several tier phases
     - R
   * - noc_elab_full ``noc_elab_4x4x4``
     - The network at full size. It is listed for ``make test-full`` only,
       because its build takes too long for every landing.
     - A1
   * - axi_chk ``reset_idle``
     - Self-test of the AXI port checker: readies in the first cycle after
       reset pass, a ready held high in reset is flagged
     - R

Power management
----------------

Power management is checked at two levels. The ``bn_pwr`` testbench drives
the controller's published ports and compares every output in every cycle
with a model of the power states written from the specification and the
neighbor handshake. The mesh scenarios then check what is seen at the tier
ports: each tile's ``pwr_state_o``, ``pctl_off_req`` and ``pctl_off_ack``,
and the bond fields of every vertical link.

Power controller model
~~~~~~~~~~~~~~~~~~~~~~

``dv/common/bn_pctl_model.sv`` stands in for the tile's power controller.
The mesh testbench places one per node. It raises ``pctl_off_ack`` a random
number of cycles after ``pctl_off_req`` rises and lowers it the same way
after the request falls. You set the range with ``+pctl_lat_min`` and
``+pctl_lat_max`` (20 and 80 by default, the ramp of a real power switch).
The latencies come from ``+seed`` and the node number, so a run repeats
exactly.

The model carries the handshake rules as concurrent assertions: the
request never falls before the acknowledge rises, it never rises while the
acknowledge is high, and it is never unknown out of reset. A request that a
tile reset takes down before the acknowledge is counted as an abort, not an
error, because the protocol allows it. The mesh testbench adds that a tile
never reports Active or Clock-gated while its request or acknowledge is
high.

Unit testbench (dv/unit/pwr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model in ``tb_pwr.sv`` follows the protocol's nine internal states and
checks ``state_o``, ``pctl_off_req_o``, ``iso_o``, ``sleep_o``,
``router_rst_n_o``, ``warm_o`` and ``router_en_o`` in the middle of every
cycle. Neighbors raise ``quiet_i`` a few cycles after ``sleep_o``, and the
router domain reports ``router_up_i`` a few cycles after its reset ends.
Add ``+trace`` to a run to print every cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``pwr_sleep_wake``
     - Idle count to gating, arrival, wake and busy while gated, abort from
       DRAIN and ISOLATE, the power-off handshake, wake from Off with a held
       wake, then random inputs. Fails unless every arc of the state diagram
       was taken. This is the test that the mutant table names for
       ``bn_pwr``.
     - A4
   * - ``pwr_thresholds``
     - Both thresholds 0, a gate threshold of 1 and of 65,535, an off
       threshold of 0, adjacent thresholds, and a threshold lowered while
       counting
     - A4
   * - ``pwr_commit_gate``
     - Wake, arrival and busy in the cycle that would end with gating, and a
       wake in the first gated cycle (three cover counts, each must be
       non-zero)
     - C1
   * - ``pwr_commit_off``
     - Wake and arrival in the power-off commit cycle, wake in ISOLATE and a
       wake held from OFF_REQ (four cover counts)
     - C1
   * - ``pwr_off_handshake``
     - Twelve power cycles with controller latencies of 20 to 80 cycles
     - A4
   * - ``pwr_reset_states``
     - Reset in each of the nine states, then a wake in the first cycle after
       it (fails unless a reset was seen in every state)
     - R
   * - ``pwr_random_1``, ``pwr_random_2``
     - Random inputs within the neighbor rules, with resets, at a slow and a
       fast pace
     - A4, R

Mesh scenarios
~~~~~~~~~~~~~~

The scenarios are in ``dv/top/mesh/tb_mesh_scn_pwr.svh``. ``mesh_small``
runs them on the 2x2x4 mesh in every landing, and ``mesh`` lists the 4x4x4
runs in ``tests_full.txt``. The wake penalty is the latency of a request
from its port handshake to the slice port (the first flit) through sleeping
routers, less the latency of the same request sent 12 cycles behind a warm
request on the same path, which keeps every router on the path awake.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``pwr_idle_gate``
     - After traffic and 2,000 idle cycles every tile reports Clock-gated or
       Off, the bond of every vertical link is still, and no power-off is
       requested. Traffic then completes.
     - A4
   * - ``pwr_wake_gated``
     - Wake penalty of 10 cycles or fewer for reads and writes on the local
       path, one hop in x, y, up and down, and corner to corner
     - A4
   * - ``pwr_random_gate``, ``pwr_random_off``
     - Random traffic in rounds with idle gaps long enough to gate, and for
       ``pwr_random_off`` to switch off, scoreboard running. Prints the gate,
       wake and power-cycle counts and requires them to be non-zero.
     - A4, I2
   * - ``pwr_commit_gate``, ``pwr_commit_off``
     - A node reads its own slice, then again after a delay swept across the
       commit cycle. Every read completes within the wake bound, and the
       cover count (a handshake in the cycle the state changes, or the delay
       at which the router first sleeps) must be non-zero.
     - C1
   * - ``pwr_wake_off``
     - After ``OFF_THRESHOLD`` idle cycles every tile is Off with its
       request acknowledged. A corner-to-corner read wakes only the routers
       on its XYZ path, and its added latency is reported.
     - A4
   * - ``pwr_reset_gated``, ``pwr_reset_off``
     - A tier reset while every router sleeps, traffic from the first cycle
       after it, then gating again
     - R
   * - ``pwr_load``
     - Uniform traffic at 5 % offered load, 3:1 reads to writes, for the
       enable count below
     - A4

Offered load counts every flit that the NIs inject, requests and
responses, per node and cycle. Reads and writes of AxLEN 0 to 7 both carry
AxLEN + 3 flits, so 5 % is one transaction per node every 130 cycles on
average.

Flop-cycles under enable
~~~~~~~~~~~~~~~~~~~~~~~~

``make enable-count`` measures the router's flop-cycles under clock enable
against the ungated count, in three steps:

1. Yosys reads ``rtl/bn_tile.f`` as synthesis does (``BN_ASAP7``, so every
   ``bn_clk_gate`` is a PDK clock gate), lowers it to single-bit flops and
   counts the flops on each gate's output and on the ungated clock
   (``scripts/enable_flops.tcl`` and ``scripts/enable_flops.py``). A flop
   belongs to the router when its output is named under ``u_router``.
2. The 2x2x4 mesh is built with a counter bound to every ``bn_clk_gate``
   (``dv/common/bn_clk_gate_count.sv``) and runs ``pwr_load`` for 20,000
   cycles after a warm-up. Each counter counts the cycles in which its
   input clock ticks with the enable high, so a gate behind another gate
   counts only the cycles that reach it.
3. The ratio is the sum over gates of flops times enabled cycles, plus the
   ungated router flops times all cycles, divided by all router flops times
   all cycles, over every tile of the mesh.

The target prints beside the figures and fails when a figure cannot be
obtained or the router ratio is above 15 %. ``make power`` then reads the
tile netlist of ``make synth`` and the VCD of one tile (tier 1, tile 0) from
the same run into OpenSTA at the slow corner and reports the power. The
power is reported, not targeted, and both targets run outside CI.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Measure
     - Requirement
     - Result
   * - ``bn_pwr`` against the protocol model (``make test``, eight ``pwr``
       tests)
     - every output, every cycle
     - All eight pass, every arc of the state diagram is taken and every
       commit-cycle cover point is hit
   * - Gating after 2,000 idle cycles (``mesh_small/pwr_idle_gate``)
     - every router and vertical link gated
     - All 16 routers Clock-gated and every vertical link still with
       ``sleep`` set and ``awake`` clear. The last router gated 15 cycles
       after the last transaction ended.
   * - Wake penalty from Clock-gated (``mesh_small/pwr_wake_gated``)
     - 10 cycles or fewer
     - 0 cycles for reads and writes on every path: local 7 cycles, one
       hop in x or y 10, one hop up or down 12, corner to corner 28, the
       same as through awake routers
   * - Commit-cycle sweep (``mesh_small/pwr_commit_gate``)
     - cover count non-zero, no loss
     - 1 same-cycle hit and 1 awake-to-asleep boundary over 40 delays,
       every read answered
   * - Random traffic with gating (``mesh_small/pwr_random_gate``)
     - no loss, gating seen
     - Scoreboard clean, 117 gate and 101 wake events
   * - Router flop-cycles under enable at 5 % load (``make enable-count``)
     - 15 % or less
     - 3.44 % (155.7 million of 4,521 million router flop-cycles, 16 tiles,
       20,000 cycles at a measured 0.050 flits/cycle/node). The router has
       14,128 flops, 14,119 of them behind 121 clock gates. The whole tile,
       NIs included, is at 53.89 %.
   * - Tile power at the slow corner (``make power``)
     - reported
     - Not run yet, because it needs the netlist of ``make synth``

The mesh figures were measured before the last change to ``bn_pwr``'s
power-up sequence. ``pwr_idle_gate`` and ``pwr_wake_gated`` were run with
``make test``, the others in the 2x2x4 testbench built for ``make
enable-count``, which adds only the enable counters. The 4x4x4 power runs
have not been built.

Protocol model counterexamples
------------------------------

Each fault that a protocol model finds in an earlier rule has a test.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Model fault
     - Test
     - Status
   * - ``EARLY_SLVERR``: write performed after its SLVERR
     - mesh_small ``reset_write_order``
     - Exists
   * - ``LOCAL_RECOVERY``: a dropped write from a reset tier lands after
       newer traffic
     - mesh_small: a tier-1 initiator's write held at a tier-0 slice across a
       ``por_n`` of tier 1, then a newer write from another initiator to the
       same address, then a read that must see the newer data
     - Not written yet
   * - ``KEEP_SLICE``: an old slice answer paired with a new request
     - mesh_small ``reset_stale_read_dst``; ni_tgt ``ni_tgt_reset``
     - Exists
   * - ``NO_BYPASS``: tail released while the same ID allocates
     - ni_init ``ni_init_same_id_alloc_release``: one ID, the last R beat or
       the B of the only outstanding slot is stalled and then handshaked in
       the cycle the next same-ID AR or AW is accepted (cover point CP-NI-02,
       the test fails if it is never hit)
     - Exists
   * - ``PWR-10``: a stale ``hold`` at DRAIN entry
     - mesh: a router drains again while a neighbor's ``hold`` from the last
       power cycle is still high, and must wait in Clock-gated
     - Not written yet, because the hold flags are not built
   * - ``PWR-11``: reset during the power controller handshake
     - pwr ``pwr_reset_states`` (reset in OFF_REQ, in OFF and while the
       acknowledge falls, then bring-up through POWER_UP, RESET and
       BRING_UP). The mesh version needs power-off.
     - Exists at unit level
   * - ``NO_PICK_STALL``: one slot released twice
     - ni_init ``ni_init_release_pick``: one ID, single-beat bursts and RREADY
       and BREADY low half the time, so releases of one ID fall in
       consecutive cycles and two cycles apart across a ready stall (cover
       point CP-NI-03, the test fails if either is never hit)
     - Exists

Cover points
------------

Functional coverage is not collected yet, so these cover points are a plan.
Each is to be written as an SVA ``cover property`` in a bound checker or as a
testbench counter that the named test prints and requires to be non-zero.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - ID
     - Event
     - Test
   * - CP-AX-01
     - A same-ID read response arrives out of order and is held
     - ni_init ``ni_init_basic``, mesh ``random_s1``
   * - CP-AX-02
     - AR or AW stalled with every slot of its kind in use
     - ni_init ``ni_init_full``
   * - CP-AX-03
     - NI-generated DECERR waits behind an older request of its ID
     - ni_init ``ni_init_errors``
   * - CP-AX-04
     - W valid before its AW is accepted
     - ni_init ``ni_init_backpressure``
   * - CP-AX-05
     - Exclusive access completed OKAY
     - ni_pair ``ni_pair_random_1``
   * - CP-NI-01
     - Slice holds AWREADY until WVALID
     - ni_tgt ``ni_tgt_aw_after_w_1``
   * - CP-NI-02
     - Release of an ID's only slot in the cycle the same ID allocates
     - ni_init ``ni_init_same_id_alloc_release``
   * - CP-NI-03
     - An ID released in two consecutive cycles
     - ni_init ``ni_init_release_pick``
   * - CP-LK-01
     - A VC's credit count reaches zero and recovers
     - router ``router_saturated``
   * - CP-LK-02
     - A downstream VC holds one packet's tail and the next packet's head
     - router ``router_stream``
   * - CP-LK-03
     - Poisoned tail on a write request and on a read response
     - vlink ``reset_low``, mesh_small ``tier_reset_1``
   * - CP-LK-04
     - Bring-up with flits still in the receiver's VCs
     - vlink ``reset_half``
   * - CP-LK-05
     - Vertical FIFO at its highest occupancy
     - vlink ``load_full``
   * - CP-RT-01
     - Adaptive selection takes a port other than the pick
     - router ``router_balanced_buffer``
   * - CP-RT-02
     - A selection tie resolved to the pick
     - router ``router_balanced_buffer``
   * - CP-RS-01
     - AXI request presented in the first cycle after reset
     - mesh_small ``tier_reset_0``, ni_pair ``ni_pair_reset``
   * - CP-RS-02
     - Stale response discarded
     - mesh_small ``reset_stale_read_src``
   * - CP-RS-03
     - Poisoned response with the current epoch answered SLVERR
     - ni_init ``ni_init_poison``
   * - CP-RS-04
     - Reset event seen by a tier already in recovery
     - recover ``recover_stack``
   * - CP-C2
     - A 9-flit write waits behind saturated reads while the initiator's
       reorder buffer is full
     - no test yet

Not built yet
-------------

The following are planned but are not run in this version, and each is on
the known-issues list:

* Coverage (``make coverage``): no line, branch or cover-point figures are
  collected.
* Formal (``make formal``): the SymbiYosys proofs of credit conservation, no
  loss or duplication, and a progress bound for the response class on a
  2x2x2 mesh are not written.
* Mutants: ``make mutants-draw`` has drawn the table in
  ``dv/mutants/mutants.tsv``, which also holds each row's latest result.
  This plan records no mutant score.
* Power-off (A4 and C1): the power-off runs and the neighbor handshake
  counterexample ``PWR-10`` wait for the neighbor handshake, and ``make
  power`` has not been run.
* Cost network (I3 and C3): ``bn_cost`` is not built, so there is no
  convergence test, and cost selection falls back to the pick.
* Throughput (A2): the saturation test needs balanced mode and cost
  selection, which the tier cannot select until the register block and the
  cost network are built.
* Registers: ``bn_csr`` is not built. There is no register test beyond the
  PSLVERR that every APB transfer gets.
