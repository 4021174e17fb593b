Known Issues
============

This list holds every feature not yet built, every missed target and every
test that fails, one line and a reason each. Work may land with entries here,
but a release needs all its features and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Power-off neighbor handshake
     - The ``sleep`` and ``hold`` flags between routers and toward the NIs,
       the hold logic in the router and the link-down at the off request
       are not built. ``bn_pwr`` therefore never leaves DRAIN, so routers
       stop at Clock-gated and ``pctl_off_req`` stays 0.
   * - Sleeping neighbor in cost selection
     - ``bn_cost`` takes a neighbor as asleep only when its link is not up.
       The neighbors' sleep flag belongs to the power-off handshake, which
       is not built.
   * - Cost saturating at its maximum under hotspot load
     - No top-level run raises ``COST_CFG.CLAMP`` and drives the tables to
       254 under hotspot traffic. Saturation at 254 and the edge value 255
       are checked only in the ``cost`` unit testbench.
   * - Formal proofs (``make formal``)
     - Not written. No proof is claimed.
   * - Coverage (``make coverage``)
     - Not collected. No line, branch or cover-point figure is claimed.
   * - Saturation and throughput tests
     - The open-loop load generator and the load sweep over the uniform,
       transpose and hotspot patterns are not written. No saturation figure
       exists, and the comparison against conventional mode with buffer-level
       selection is not made.
   * - Cost convergence on the 4x4x4 mesh
     - ``mesh/cost_convergence`` is in the slow list and has not been run
       (see the 4x4x4 entry below). The 2x2x4 run
       (``mesh_small/cost_convergence``) covers the rule at a diameter of 5.
       The scenario reads each router's cost entries and routed count from
       the tier's nets above the tile, so the hierarchical build can reach
       them.
   * - Zero-load latency in every routing mode
     - ``mesh_small/latency`` and ``mesh/latency`` measure the reset mode
       (balanced odd-even with cost selection) only. A run that changes the
       mode with ``set_mode_all`` before measuring is not written.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - CI time of thirty minutes
     - Missed. On 8 cores shared with other builds, ``.ci/run`` on a clean
       clone took 28.0 minutes through ``make test`` (lint, elab and 184
       test runs), and ``make mutants-ci`` took 11 minutes for 26 rows on a
       clean clone of the final tree, so about 39 minutes in all. The
       ``mesh_small`` and ``noc_elab`` builds take most of it, because one
       large C++ file of each is compiled at -O1 as a whole.
   * - All 64 initiators under random traffic (4x4x4)
     - Not run. The ``mesh`` testbench builds the tile once as a
       hierarchical block, but no 4x4x4 build has finished on the shared
       development machine. The tile's verilation alone takes 4.4 GB, the
       top level about 4.2 GB and 547 C++ files, and one attempt was
       stopped by the kernel's out-of-memory killer while other builds
       ran. Until its build time and memory are measured, its runs
       (``random_fill``, ``random_busy``, ``full_reset``, ``tier_reset_0``
       to ``3``, ``poweron_first_access``, ``latency``,
       ``write_behind_reads``, ``local_recovery``, ``cost_convergence``,
       ``pwr_idle_gate`` and the soak and power runs) are in
       ``dv/top/mesh/tests_full.txt`` (``make test-full``). The
       per-landing top-level runs use the 2x2x4 mesh.
   * - Multi-hop horizontal latency
     - ``mesh/latency`` measures three hops in x, y and z, but it has not
       run yet (see the 4x4x4 entry). ``mesh_small/latency`` measures one
       horizontal hop only.
   * - Vertical credit loop under fast drift
     - 9 cycles while a drift of 1 ps every 4 cycles crosses exact clock
       alignment (target 8). One VC still streams at the slower clock's full
       rate. ``vlink/loop_drift`` is listed as known failing.
   * - Tile size
     - 238,317 cells, 35,814 flops and 63 register-file macros after
       ``make synth`` with the cost network, against about 60,000 cells and
       40 to 60 macros in the plan. The 256-bit request queues in
       ``bn_ni_init``, the per-slot route fields in ``bn_inport`` and the
       cost tables in ``bn_cost`` (about 4,400 flops) are the largest flop
       groups.
   * - Tile timing after the cost network
     - The ``make synth`` run with the cost network gave a worst slack of
       -342 ps, from ``up_absent_i`` through allocation to ``routed_o`` and
       on into the cost unit's count and dirty mask. The routed-flit count
       is now registered in the router, which removes those paths, but
       synthesis has not been run again. The same run also showed
       ``up_absent_i`` through allocation into the vertical link's credit
       count at -77 ps, a path the cost network does not touch.
   * - Timing margin on the vertical credit path
     - ``make synth`` meets 400 MHz before placement, but the worst path
       (+122 ps) runs from the vlink credit compare through allocation and
       back into the vlink credit count in one cycle. It will likely fail
       after placement. Breaking it costs a cycle of the vertical credit loop.
   * - ``make pnr``
     - Not run. A whole tile of about 238,000 cells does not fit the
       machine's memory, and a unit-by-unit run was not set up. No layout,
       routing or sign-off timing result is claimed.
   * - Gate-level run from X of the synthesized tile
     - Not run for the tile. Only ``bn_vlink`` and ``bn_ni_tgt`` netlists
       were run from X in Icarus during development, outside ``make``.

Weaknesses found and not yet fixed
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. V[d] takes the least neighbor over the set
       for a packet entering from Local, so a router can advertise a path
       that a packet arriving through another port may not turn into. Its
       effect on saturation is not measured yet.
   * - Power-on abort at 4x4x4
     - A first top-level run at 4x4x4, made before the register block and
       the cost network were added, answered requests issued in the first
       cycle after power-on with SLVERR and left some unanswered. For a
       mapped burst of up to 8 beats an initiator NI makes SLVERR only in
       two ways. Either its tier enters recovery after injecting the
       request (an abort), or a poisoned response arrives because a
       vertical link session ended after recovery. Nothing that differs at
       4x4x4 was found to do either: the address decode, the sequencer's
       2 x ``RST_LEAD`` hold after every reset, the armed recovery exit,
       the mode merge and the abort, which marks injected slots only. The
       ``recover_poweron`` and ``recover_poweron_seq`` runs power the stack
       up in 63 release orders and spacings and find no second entry into
       recovery. The stimulus passes at 2x2x4
       (``mesh_small/poweron_first_access``, ``reset_first_por_all``). It
       has not been reproduced at 4x4x4, because no 4x4x4 testbench build
       has completed and run. Earlier attempts ran out of memory on the
       testbench's route model, whose recursive reachability search is now
       iterative.
       ``mesh/poweron_first_access`` and ``noc_elab_full``
       ``first_cycle_4x4x4_*`` keep the stimulus (``make test-full``). No
       root cause is claimed.
   * - Selection mode after a lone ``por_n``
     - Only the routing mode crosses the bond, so a tier that leaves
       ``por_n`` alone runs cost selection until software writes ``MODE``
       again. This is legal but differs from the running tiers.
   * - Mutant waivers
     - M03 (bn_inport) and M14 (bn_vlink) are waived with reasons in
       ``dv/mutants/mutants.tsv``. No eqy proof was made for M03.
   * - NI credits after a tile reset while the router is off
     - Not reachable yet, because power-off is not entered. A tile reset that
       finds ``pctl_off_ack`` high keeps the router in reset for the
       power-up, but the NIs advertise their ejection credits at once, and
       those would be lost. The NIs must wait for the router's ``ready``
       before they advertise.
   * - Clock-gating measurements at 4x4x4
     - Gating of every router and vertical link after 2,000 idle cycles and
       flop-cycles under enable are measured on the 2x2x4 mesh only
       (``mesh_small/pwr_idle_gate``, ``make enable-count``). The 4x4x4
       run ``mesh/pwr_idle_gate`` has not run (see the 4x4x4 entry).
   * - Clock enables on the allocation path
     - The per-VC, S2 and crossbar clock enables are decoded from the
       allocator's grant, the S1 critical path, so the clock gate's setup
       time adds to it. Not timed yet.
   * - Late-write check after a reset
     - ``+check_late_writes`` is set only in the local-recovery runs and the
       4x4x4 reset runs. An earlier form that also judged writes still waiting in
       their NI flagged such writes in the ``mesh_small`` tier reset runs,
       and the narrowed form has not been run at 2x2x4. A write whose slice
       answered SLVERR is not judged.
   * - Register counter checks
     - Counter wrap at 2^32 is not reached in simulation, because software
       can only clear a counter. ``POISON_COUNT`` is checked only to be 0 in
       runs without a reset, because the testbench cannot see which packets
       a link cut. Per-router ``ROUTED_FLITS`` is exact only in XYZ mode,
       and adaptive modes check the sum over the network.
   * - Power-off runs on the mesh
     - Power-off cannot be entered yet. Wake from Off, power-off under
       random traffic, the power-off commit sweep and a reset while off
       also need 65,536 idle cycles per step at the reset value of
       ``OFF_THRESHOLD``, so they run only in ``make test-full`` (4x4x4)
       and are listed as known failing.
   * - Commit-cycle cover at the top level
     - The mesh sweep sees the commit only through ``pwr_state_o``, so its
       cover counts a handshake in the cycle the state changes or the
       first delay at which the router sleeps. The exact colliding cycle
       is covered in the ``pwr`` unit tests. Since the cost network joined
       the tile, its bring-up resend moves the cycle at which a router
       first goes idle, the sweep window no longer reaches the commit, and
       ``mesh_small/pwr_commit_gate`` fails its cover check. It is listed
       as known failing.
   * - Tile power
     - ``make power`` has not been run, because it needs the tile netlist
       of ``make synth``. The load run's VCD holds the whole testbench
       (1.7 GB for 4,000 cycles), because Verilator ignores the scope given
       to ``$dumpvars``.
   * - Mutant survivor
     - M25 (``bn_cost``: the S4 valid flop leaving reset set) survives
       ``router_balanced_cost`` and the ``cost`` reset and idle runs, because
       the stage's data flops hold zero in simulation, and needs a test
       from random initial state. The pool has 30 rows: 4 rows left
       it when their lines were rewritten, and a top-up draw replaced them.
