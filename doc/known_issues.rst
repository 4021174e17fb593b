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
   * - Cost saturating at its maximum under hotspot load at 4x4x4
     - ``mesh/cost_saturation`` has not run (see the 4x4x4 entry below).
       ``mesh_small/cost_saturation`` passes at 2x2x4: the tables reach 254
       with ``COST_CFG.CLAMP`` at 255 and recover to the hop counts.
   * - Formal proofs (``make formal``)
     - Not written. No proof is claimed.
   * - Coverage (``make coverage``)
     - Not collected. No line, branch or cover-point figure is claimed.
   * - Cost convergence on the 4x4x4 mesh
     - ``mesh/cost_convergence`` has not run yet (see the 4x4x4 entry
       below). The 2x2x4 run (``mesh_small/cost_convergence``) covers the
       rule at a diameter of 5.
   * - Zero-load latency in every routing mode at 4x4x4
     - ``mesh/latency_modes`` has not run (see the 4x4x4 entry below).
       ``mesh_small/latency_modes`` passes in all five routing and selection
       modes at 2x2x4, over one hop in x and y.
   * - Forced early turn (corner case C4) at 4x4x4
     - ``mesh/turn_corner`` has not run (see the 4x4x4 entry below).
       ``mesh_small/turn_corner`` passes at 2x2x4, where every forbidden
       turn sits at the first hop.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - CI time of thirty minutes
     - Not timed end to end with the current layout. Before the 4x4x4 mesh
       joined ``make test``, ``.ci/run`` took about 39 minutes on 8 shared
       cores (28.0 through ``make test`` and 11 for ``make mutants-ci``, one
       after the other). The 4x4x4 build now takes 6 minutes 55 seconds
       (3.1 GB peak) and simulates about 200 cycles a second, and the
       ``mesh_small`` build and its 42 runs take 3 minutes 55 seconds.
       ``noc_elab`` is still built as a whole, because it holds meshes of
       two sizes, so its compile is the longest step left.
   * - All 64 initiators under random traffic (4x4x4)
     - Not run in CI yet. The 4x4x4 build now works (the tile is built
       once as a library, 6 minutes 55 seconds in all), and
       ``mesh/latency`` and ``mesh/cost_convergence`` pass on it. The
       per-landing 4x4x4 runs are in ``dv/top/mesh/tests.txt`` (``make
       test``): ``random_fill``, ``full_reset``, ``tier_reset_0`` to ``3``,
       ``poweron_first_access``, ``poweron_first_access_all``,
       ``latency_modes``, ``cost_convergence``, ``cost_saturation`` and
       ``turn_corner``.
   * - Saturation on the 4x4x4 mesh
     - Not judged. The three 4x4x4 runs of ``make saturation``
       (``dv/top/mesh/tests_sat.txt``) need a 4x4x4 build, and none has
       finished (see the entry above), so the 0.30 flits/cycle/node target
       and the mode comparison at full size are not measured. Only the
       2x2x4 sweep (``TESTS=mesh_small make saturation``) has run. The
       simulation speed of the 4x4x4 mesh is not known, so the sweep is
       sized from the 2x2x4 runs (about 170 cycles per second at 2x2x4
       under load) and whether it ends in about 30 minutes is not measured.
   * - Multi-hop horizontal latency
     - ``mesh/latency_modes`` measures three hops in x, y and z, but it has
       not run yet (see the 4x4x4 entry). ``mesh_small/latency`` measures one
       horizontal hop only.
   * - Vertical credit loop under fast drift
     - 9 cycles while a drift of 1 ps every 4 cycles crosses exact clock
       alignment (target 8). One VC still streams at the slower clock's full
       rate. ``vlink/loop_drift`` is listed as known failing.
   * - Router flop-cycles under enable at 5 % load
     - Missed: 32.09 % against 15 % (``make enable-count``, before the
       power-off handshake was merged). The router's own clock gate is
       enabled in 99.75 % of the cycles at 5 % load, and 5,985 of its
       20,104 flops have no finer enable below that gate. Why the router
       clock runs in almost every cycle at this load has not been found.
       The figure was 3.44 % before the cost network joined the router.
   * - Tile size
     - 246,392 cells, 35,768 flops, 191 clock gates and 63 register-file
       macros after ``make synth``, against about 60,000 cells and 40 to 60
       macros in the plan. The 256-bit request queues in
       ``bn_ni_init``, the per-slot route fields in ``bn_inport`` and the
       cost tables in ``bn_cost`` (about 4,400 flops) are the largest flop
       groups.
   * - Tile timing after placement
     - ``make synth`` meets 400 MHz with a worst slack of +213.7 ps, but
       synthesis has no wire delay. The worst paths start at the tier
       straps ``down_absent_i`` and ``up_absent_i``, which carry the full
       input budget of 750 ps although they never change in operation, and
       run through allocation into the input buffers' clock-gate enables.
       Between registers the worst slack is +782.7 ps.
       No placed timing exists (see ``make pnr``).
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
   * - Balanced mode saturates below conventional mode at 2x2x4
     - ``TESTS=mesh_small make saturation`` (seeds 81 to 83) gave a
       saturation load of 0.653 against 0.668 flits/cycle/node under uniform
       traffic, 0.438 against 0.453 under transpose and 0.615 against 0.617
       under hotspot, for balanced mode with cost selection against
       conventional mode with buffer-level selection. Two more uniform seeds
       gave 0.627 against 0.673 and 0.625 against 0.700, so the uniform loss
       holds on every seed run. No cause is claimed, and the comparison at
       4x4x4 is not made yet.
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
   * - Sleeping neighbor in cost selection
     - ``bn_cost`` now takes a neighbor as asleep from its ``sleep`` flag or
       a link that is not up, unless this router drives ``wake`` toward it.
       No test yet checks a selection made beside a sleeping neighbor.
   * - Power-off across the bond
     - The two-router cases run across the bond in ``dv/unit/tile_stack``
       with both tiers on one clock only. No test crosses a phase offset
       during a power-off, and PWR-03 (a new drain while the old ``hold``
       is still crossing) is met by the abort sweep, not at a chosen cycle.
   * - Clock-gating measurements at 4x4x4
     - Gating of every router and vertical link after 2,000 idle cycles and
       flop-cycles under enable are measured on the 2x2x4 mesh only
       (``mesh_small/pwr_idle_gate``, ``make enable-count``). The 4x4x4
       run ``mesh/pwr_idle_gate`` has not run (see the 4x4x4 entry).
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
     - The 2x2x4 runs ``pwr_wake_off``, ``pwr_off_path``, ``pwr_random_off``,
       ``pwr_reset_off``, ``pwr_commit_off`` and ``pwr_stale_hold`` lower
       ``OFF_THRESHOLD`` to 800 through the register port and are in the
       per-landing list, with 4x4x4 versions in ``make test-full`` that
       have not run against the neighbor handshake. In the 2x2x4 runs every
       router reaches Off about 930 cycles after traffic ends.
       ``pwr_wake_off`` and ``pwr_reset_off`` still fail one check. It
       requires every bond pair to have been still for 100 cycles in the
       cycle of the last ``pctl_off_ack``, but the pointers of the last
       sessions to end are cleared 70 to 80 cycles before that, as the
       link session rules require. ``pwr_stale_hold`` fails only its cover
       count (next entry).
   * - Stale ``hold`` at the top level (``PWR-10``)
     - The stale answer lasts only the two bond synchronizers, about six
       cycles after ``sleep`` falls, and every wake that the mesh testbench
       can cause brings traffic or a cost-table resend that keeps the router
       busy for longer. ``pwr_stale_hold`` requires its cover count to be
       non-zero, so it fails if its stimulus misses the window. The unit
       testbench of ``bn_pwr`` drives both hold inputs from one signal and
       cannot present a stale hold either.
   * - Commit-cycle cover at the top level
     - ``pwr_commit_gate`` and ``pwr_commit_off`` now find the commit cycle
       from a calibration read and sweep around it, because the cost
       network's bring-up resend had moved the cycle out of the old fixed
       window. The mesh sweep sees the commit only through ``pwr_state_o``
       and ``pctl_off_req``. Both pass at 2x2x4.
   * - Horizontal handshake at the top level
     - The mesh testbench checks ``sleep`` and ``hold`` only on the bond,
       because the horizontal links are inside the tier, so rules P2 and
       P3 on horizontal links are not checked there.
   * - Tile power
     - ``make power`` gives 65.7 mW for one tile at 5 % load, but only the
       tile's ports and a few nets (5,354 of 851,139 pins) take their
       activity from the VCD, because the synthesized netlist is flat and
       its flops are unnamed. Every other pin uses activity that OpenSTA
       propagates, the clock tree is ideal, and 53.7 mW comes from the PDK's
       placeholder register-file libraries. The load run's VCD holds the
       whole testbench (4.7 GB for 4,000 cycles), because Verilator ignores
       the scope given to ``$dumpvars``.
   * - Mutant rows not yet run
     - The register block's
       rows M32 to M34 are drawn but have not been run, because each needs
       its own ``mesh_small`` build. These rows are outside ``make
       mutants-ci`` until they are killed. The pool has 30 rows: 4 rows left
       it when their lines were rewritten, and a top-up draw replaced them.
