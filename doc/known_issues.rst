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
   * - Formal proof on the 2x2x2 mesh
     - Not reached. ``make formal`` proves credit conservation, no loss or
       duplication and a response progress bound on one ``bn_router`` (at
       two corners of the 2x2x2 mesh) and on a ``bn_vlink`` pair at a fixed
       phase instead, to bounded depths only (see the Verification Plan,
       section Formal proofs). One router with free sources took minutes
       per step once flits reached its outputs, so a mesh of eight routers
       and four link pairs was not attempted.
   * - Coverage (``make coverage``)
     - Not collected. No line, branch or cover-point figure is claimed.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Vertical credit loop under fast drift
     - 9 cycles while a drift of 1 ps every 4 cycles crosses exact clock
       alignment (target 8). One VC still streams at the slower clock's full
       rate. ``vlink/loop_drift`` is listed as known failing.
   * - Balanced mode saturates below conventional mode
     - The requirement asks for the comparison to be printed and a loss to
       be listed. ``make saturation`` on the 4x4x4 mesh gave a saturation
       load of 0.467 against 0.546 flits/cycle/node under uniform traffic,
       0.213 against 0.252 under transpose and 0.338 against 0.351 under
       hotspot, for balanced mode with cost selection against conventional
       mode with buffer-level selection. The 2x2x4 sweep shows the same
       order (0.653 against 0.668, 0.438 against 0.453, 0.615 against
       0.617). Balanced mode with cost selection meets its own target
       (0.30 or more under uniform traffic). No cause is claimed. Candidates
       are the cost table's use of the Local-port admissible set (DR-16) and
       ranks that lag the buffers under load.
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
       No placed timing exists (see ``make pnr``). The power-off changes
       added a refund check to the vertical credit path into allocation
       and a session term to the router's idle output after that synthesis
       run; neither has been timed.
   * - ``make pnr``
     - Not run. A whole tile of about 246,000 cells does not fit the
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
   * - Depth of the formal proofs
     - Every proof is bounded, and the depths are shallow. The router
       proofs end in cycle 7, and no flit enters before cycle 3. The link
       pair proof ends in cycle 40, and no flit enters before cycle 32. A
       fault that needs fuller buffers, longer packets or more cycles is
       outside them. The router's response progress bound is not proved at
       all, because no chosen flit can wait its bound of 6 cycles within the
       depth. The link pair's bound of 8 cycles is proved only for flits
       that enter in the first cycle of traffic. Depth 16 on the router
       did not finish in 10 minutes, and ``abc pdr`` finished neither on
       the router harness in 8 minutes nor on the link pair in 7.
   * - CI time with ``make formal``
     - ``.ci/run`` has not been timed since ``make formal`` joined
       ``make ci``. The proofs alone take 7 to 9 minutes on three cores,
       beside the other targets.
   * - Flow checker at the top level
     - ``bn_flow_chk`` is bound to every router in every build, but no run
       reports how often its link-down and power-off assertions
       (``no_flit_down``, ``no_credit_down``, ``off_out_home``,
       ``off_in_home``) were triggered, so a pass does not show that they
       were reached. They cannot tell a neighbor that powers off from one
       that is reset while it drains, and could fail on the second. The
       4x4x4 mesh, ``noc``, ``noc_elab`` and ``noc_elab_full`` have not
       been run with the checker bound. ``mesh_small``, ``tile_pair``,
       ``tile_pwr``, ``tile_stack`` and the router testbench have.
   * - Read data after a reset of tier 0 (``mesh/tier_reset_0``)
     - Data corruption, so it blocks a release. A read from node 16 to
       node 3 that is in flight when tier 0 is reset completes with data
       that no slice read returned. The tile idle count, the router's
       vertical credit idle and the bond ``hold`` condition were each
       restored to their earlier form in turn, and the fault stayed the
       same to the cycle, so none of them is the cause. The run passed on
       the tree before the later power-off changes to the links (the first
       form of the neighbor handshake), and fails since them. The other
       tier resets, ``full_reset`` and ``random_fill`` pass at 4x4x4.
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. V[d] takes the least neighbor over the set
       for a packet entering from Local, so a router can advertise a path
       that a packet arriving through another port may not turn into. Its
       effect on saturation is not measured yet.
   * - Power-on fault seen once at 4x4x4
     - A first top-level run at 4x4x4, made before the register block and
       the cost network were added, answered requests issued in the first
       cycle after power-on with SLVERR and left some unanswered. It does
       not reproduce on the current RTL: ``mesh/poweron_first_access`` (the
       original stimulus), ``mesh/poweron_first_access_all`` (every
       initiator in the first cycle), ``mesh/reset_first_por_all`` and the
       ``noc_elab_full`` ``first_cycle_4x4x4_*`` runs pass in every landing.
       The same runs also pass with the reset sequencer's later change (the
       link reset held 2 x ``RST_LEAD`` after ``por_n``) taken out in a
       scratch copy, so that change is not shown to be the fix. The
       ``recover_poweron`` and ``recover_poweron_seq`` runs power the stack
       up in 63 release orders and spacings and find no second entry into
       recovery. No root cause is claimed, because the failing build is not
       kept and the fault could not be reproduced.
   * - Selection mode after a lone ``por_n``
     - Only the routing mode crosses the bond, so a tier that leaves
       ``por_n`` alone runs cost selection until software writes ``MODE``
       again. This is legal but differs from the running tiers.
   * - Mode write while routers are Off (review finding DR-06)
     - Configuration is read only from the always-on register block, but
       no run writes ``MODE`` while a router is Off and then wakes it with
       traffic, so that half of the finding has no covering test.
   * - Review of the power-off handshake
     - The design review table has no rows for the neighbor ``sleep`` and
       ``hold`` handshake that power-off added. Its faults were found with
       the power handshake model instead (the ``PWR`` counterexamples in
       ``doc/verification.rst``).
   * - Mutant waivers
     - M03 (bn_inport) and M14 (bn_vlink) are waived with reasons in
       ``dv/mutants/mutants.tsv``. No eqy proof was made for M03.
   * - Sleeping neighbor in cost selection (review finding DR-17)
     - ``bn_cost`` takes a neighbor as asleep from its ``sleep`` flag or a
       link that is not up, unless this router drives ``wake`` toward it.
       ``cost_rank`` checks the rank beside sleeping neighbors in the unit
       testbench, but no run checks a selection beside a neighbor that is
       being woken.
   * - Power-off across the bond
     - The two-router cases run across the bond in ``dv/unit/tile_stack``
       with both tiers on one clock only. No test crosses a phase offset
       during a power-off, and PWR-03 (a new drain while the old ``hold``
       is still crossing) is met by the abort sweep, not at a chosen cycle.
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
     - The 2x2x4 runs lower ``OFF_THRESHOLD`` to 800 and the 4x4x4 runs
       (``make test-full``) to 4,000 through the register port, except
       ``mesh/pwr_wake_off``, which keeps the reset value. ``pwr_off_path``,
       ``pwr_commit_off`` and ``pwr_random_off`` pass at 2x2x4, and
       ``pwr_off_path``, ``pwr_commit_off`` and ``pwr_stale_hold`` pass at
       4x4x4. ``pwr_wake_off`` and ``pwr_reset_off`` fail one check at both
       sizes. It requires every bond pair to have been still for 100 cycles
       at the last ``pctl_off_ack``, but the pointers of the last sessions
       to end are cleared 70 to 80 cycles before that, as the link session
       rules require, so the check and the specification disagree and the
       check has not been changed. ``mesh/pwr_random_off`` sends every
       router to Off but wakes none of them again within the run, so its
       check on power cycles fails; the run is not yet sized for 4x4x4.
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
