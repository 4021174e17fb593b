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
       ``router_conventional_buffer_even``
     - Random traffic in each mode and selection, at odd and even nodes.
       Every output is a member of the admissible set, ordered packets take
       the pick, buffer selection takes the most credits, next-hop route
       fields match the routing model, no flit lost or duplicated.
     - I1, I2
   * - ``router_balanced_cost``
     - Random traffic in balanced mode with cost selection. The testbench
       plays the six neighbors and sends them tables in which one minimal
       axis is 40 cheaper toward most destinations, and changes them every
       1,500 cycles. Each adaptive head must take the port that the rank
       rule gives for the copies in force when it arrives, ordered heads
       keep the pick, every link carries the same cost entry, and once
       traffic stops the router's sent table equals the cost model's.
     - I1, I2
   * - ``router_saturated``
     - Full offered load with downstream stalls, no loss, no interleaving
       within a VC
     - I2
   * - ``router_reset_mid``
     - Reset under traffic, every credit counter restarts at zero and is
       refilled
     - I2, R

Cost unit (dv/unit/cost)
~~~~~~~~~~~~~~~~~~~~~~~~

The testbench plays the six neighbors of one ``bn_cost``. It sends each
neighbor's table one entry a cycle per link, resends it whole on every
bring-up, and keeps the last value the unit sent for every destination. The
cost model (``dv/model/bn_cost_model_pkg.sv``) gives the expected entry from
the copies the testbench has sent, the routing model's admissible set from
Local, and the routed-flit count run through the decay rule. Because the
specification fixes settled values rather than cycle timing, a table is
compared once the unit has been quiet for 300 cycles, and a test fails if it
does not settle within 20,000.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``cost_recompute``, ``cost_recompute_odd``,
       ``cost_recompute_conventional``, ``cost_recompute_xyz``
     - Bursts of random neighbor entries, then every entry against the model,
       in each mode
     - I3
   * - ``cost_saturate``
     - Neighbor values of 240 to 254 with c at 112 and at zero, entries
       saturate at 254 and 255 is never sent
     - C3
   * - ``cost_edge_low``, ``cost_edge_high``
     - Corner routers with three links, edge copies never chosen
     - I3
   * - ``cost_decay``
     - Steady routed counts for several shifts and clamps (including clamp
       0 and shift 0) give c from the decay rule, then decay to zero, then
       random pulses
     - I3
   * - ``cost_hyst_1``, ``cost_hyst_4``, ``cost_hyst_16``
     - While the unit is kept busy, no sent entry moves by less than the
       threshold and an entry moved by exactly the threshold is sent. Held
       entries are flushed once the updates stop, and the table is exact.
     - I3
   * - ``cost_resend``
     - Each of the six links goes down and up. The whole table is resent,
       and the copy of a neighbor that changed while its link was down is
       refreshed.
     - I3, R
   * - ``cost_rank``, ``cost_rank_edge``
     - ``rank_o`` for eight random lookups a cycle against the model, with
       many ties and random sleeping neighbors
     - I3
   * - ``cost_reset_mid``
     - Reset in the middle of neighbor updates and routed pulses. No entry is
       sent in reset, the rank in the first cycle after reset follows the
       hop-count copies, and bring-up resends the whole table.
     - R
   * - ``cost_idle``
     - After bring-up the unit sends nothing for 3,000 cycles and
       ``idle_o`` stays high
     - I3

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
   * - mesh ``cost_convergence``, mesh_small ``cost_convergence``
     - A hotspot burst to the central tiles of the top tier raises the
       tables. The testbench rebuilds every router's count from the tile's
       ``routed_o`` and watches the entries its cost unit sends. From
       the cycle every count is zero, each table must reach the legal hop
       count (found by a breadth-first search over legal moves and checked
       against the model's fixed point) within 64 times the diameter.
     - I3, C3

.. list-table:: Cost network figures
   :header-rows: 1
   :widths: 34 18 22 26

   * - Measure
     - Requirement
     - Measured
     - Measured by
   * - Convergence after a hotspot burst, 2x2x4 (diameter 5)
     - 320 cycles or fewer
     - 40 cycles, peak table value 75 during the burst
     - ``make test``, mesh_small ``cost_convergence``
   * - Convergence after a hotspot burst, 4x4x4
     - 576 cycles or fewer
     - not run
     - ``make test-full``, mesh ``cost_convergence``
   * - Saturation under uniform traffic, balanced mode with cost selection
     - 0.30 flits/cycle/node or more
     - not measured
     - no test yet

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
* Power (A4 and C1): ``bn_pwr`` is not built, so there are no gating, wake or
  enable-ratio tests.
* Cost convergence on the 4x4x4 mesh: the ``cost_convergence`` line is in
  ``dv/top/mesh/tests_full.txt`` and has not been run. Only the 2x2x4 run
  has a result.
* Throughput (A2): the open-loop load generator and the saturation sweep are
  not written, so no saturation figure exists.
* Registers: ``bn_csr`` is not built. There is no register test beyond the
  PSLVERR that every APB transfer gets.
