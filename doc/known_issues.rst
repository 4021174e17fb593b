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
   * - Cost network (``bn_cost``) and cost selection
     - Second build step. Cost selection takes the fixed pick.
   * - Power-off neighbor handshake
     - The ``sleep`` and ``hold`` flags between routers and toward the NIs,
       the hold logic in the router and the link-down at the off request
       are not built. ``bn_pwr`` therefore never leaves DRAIN, so routers
       stop at Clock-gated and ``pctl_off_req`` stays 0.
   * - Sleeping neighbor in cost selection
     - ``bn_cost`` does not yet receive the neighbors' sleep state.
   * - Register block (``bn_csr``) and every register
     - Last build step. Every APB transfer answers PSLVERR.
   * - Mode changes
     - Need the register block. The tier runs XYZ only.
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. Its effect is to be measured with the cost
       network.
   * - Formal proofs (``make formal``)
     - Not written. No proof is claimed.
   * - Coverage (``make coverage``)
     - Not collected. No line, branch or cover-point figure is claimed.
   * - Saturation and throughput tests
     - Need balanced mode and cost selection at the tier. Not measured.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - CI time of ten minutes
     - Missed. ``.ci/run`` took 17.6 minutes on 8 cores (lint, elab, 129
       test runs and 20 mutants). The 2x2x4 and 2x2x2 top-level testbench
       builds and the mutant run take most of it.
   * - All 64 initiators under random traffic (4x4x4)
     - Not run. The 4x4x4 testbench build needs over 20 minutes and was
       stopped by memory exhaustion while other builds shared the machine.
       Its runs are in ``dv/top/mesh/tests_full.txt`` (``make test-full``).
       Per-landing top-level runs use a 2x2x4 mesh.
   * - Multi-hop horizontal latency
     - The 2x2x4 mesh gives one horizontal hop and up to three vertical
       hops, so horizontal latency is measured over one hop only. Longer
       horizontal distances need the 4x4x4 run.
   * - Vertical credit loop under fast drift
     - 9 cycles while a drift of 1 ps every 4 cycles crosses exact clock
       alignment (target 8). One VC still streams at the slower clock's full
       rate. ``vlink/loop_drift`` is listed as known failing.
   * - Tile size
     - 198,598 cells, 30,613 flops and 63 register-file macros after
       ``make synth``, against about 60,000 cells and 40 to 60 macros in the
       plan. The 256-bit request queues in ``bn_ni_init`` and the per-slot
       route fields in ``bn_inport`` are the largest flop groups.
   * - Timing margin on the vertical credit path
     - ``make synth`` meets 400 MHz before placement, but the worst path
       (+122 ps) runs from the vlink credit compare through allocation and
       back into the vlink credit count in one cycle. It will likely fail
       after placement. Breaking it costs a cycle of the vertical credit loop.
   * - ``make pnr``
     - Not run. A whole tile of about 199,000 cells does not fit the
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
   * - Mode merge after ``por_n`` and during mode changes
     - Specified (Resets in the specification) but not built, because the
       register block is not built. Today every tier is fixed at XYZ.
   * - Held-and-idle status for mode changes
     - ``bn_recover`` counts only recovery as held. It must also count
       ``HOLD.INJECT`` when the register block lands, or ``MODE`` can never
       be written.
   * - First hop computed at request acceptance
     - A request queued before a mode change would carry the old mode's
       first hop. A mode change must find every NI queue empty, or the
       queued routes must be recomputed. An assertion (``a_first_hop``)
       catches a mismatch in simulation.
   * - Power-on abort at 4x4x4
     - A first top-level run at 4x4x4 answered requests issued in the first
       cycle after power-on with SLVERR and left some unanswered. The same
       stimulus passes at 2x2x2 and 2x2x4 (``noc_elab`` first-cycle tests,
       ``mesh_small/poweron_first_access``). It has not been re-run at
       4x4x4.
   * - Mutant waivers
     - M03 (bn_inport) and M14 (bn_vlink) are waived with reasons in
       ``dv/mutants/mutants.tsv``. No eqy proof was made for M03.
   * - NI credits after a tile reset while the router is off
     - Not reachable yet, because power-off is not entered. A tile reset that
       finds ``pctl_off_ack`` high keeps the router in reset for the
       power-up, but the NIs advertise their ejection credits at once, and
       those would be lost. The NIs must wait for the router's ``ready``
       before they advertise.
   * - Clock-gating measurements
     - Only the tile smoke test (``tile_pwr/tile_gate``) checks gating
       directly. Flop-cycles under enable at 5 % load and gating of the
       whole mesh after 2,000 idle cycles are not measured yet. The other
       unit and mesh tests run with gating on and ``bn_pwr_chk`` armed.
   * - Clock enables on the allocation path
     - The per-VC, S2 and crossbar clock enables are decoded from the
       allocator's grant, the S1 critical path, so the clock gate's setup
       time adds to it. Not timed yet.
   * - Directed mesh test for the ``LOCAL_RECOVERY`` model counterexample
     - Not written. A write from a reset tier landing after newer traffic is
       checked only in the Murphi model and, less directly, by the
       ``mesh_small`` reset runs.
   * - Power-controller model and APB driver in the testbench
     - Not written. They wait for the power and register blocks.
   * - Repeated testbench code
     - ``tb_mesh`` and ``tb_noc`` repeat the per-node model wiring, and the
       three macro views in ``dv/unit/lib`` differ only in size.
   * - Power-off runs on the mesh
     - Power-off cannot be entered yet. Wake from Off, power-off under
       random traffic, the power-off commit sweep and a reset while off
       also need 65,536 idle cycles per step at the reset value of
       ``OFF_THRESHOLD``, so they run only in ``make test-full`` (4x4x4)
       and are listed as known failing.
   * - Power checks at 4x4x4
     - ``tb_mesh_pctl.svh`` reads each tile's ``pwr_state_o`` through the
       tile instance. A Verilator hierarchical build of ``bn_tile`` cannot
       be reached that way, so the 4x4x4 power runs have not been built.
   * - Commit-cycle cover at the top level
     - The mesh sweep sees the commit only through ``pwr_state_o``, so its
       cover counts a handshake in the cycle the state changes or the
       first delay at which the router sleeps. The exact colliding cycle
       is covered in the ``pwr`` unit tests.
   * - Tile power
     - ``make power`` has not been run, because it needs the tile netlist
       of ``make synth``. The load run's VCD holds the whole testbench
       (1.7 GB for 4,000 cycles), because Verilator ignores the scope given
       to ``$dumpvars``.
   * - ``bn_pwr`` mutants
     - Not drawn, because ``bn_pwr`` is not in main yet.
