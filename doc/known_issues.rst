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
       be listed. Balanced mode with cost selection meets its own target
       (0.30 or more under uniform traffic) but saturates below
       conventional mode with buffer-level selection on every pattern of
       the 4x4x4 mesh. With the ``make saturation`` lists run one mode per
       process, it saturates at 0.483 against 0.551 flits/cycle/node under
       uniform traffic, 0.221 against 0.228 under transpose and 0.309
       against 0.376 under hotspot. Under uniform traffic the loss comes
       from the selection, because balanced routing with buffer-level
       selection gives 0.546, and a second seed gave the same picture
       (0.485, 0.541 and 0.550). Under hotspot traffic a second seed gave
       0.345 against 0.348, so the spread between seeds is as large as the
       loss and no cause is claimed for that pattern. Near saturation the
       routed-flit count sits at ``COST_CLAMP`` in 85 % of router cycles
       under uniform traffic, so the tables tie and ties go to the fixed
       pick. ``COST_CFG``
       0x0001_1B03 (decay shift 3, clamp 27) cut that share to 8 % but left
       the uniform saturation load at 0.485, so the clamp is ruled out and
       the reset values are unchanged. Recomputing neighbor-marked entries
       first was measured only at 2x2x4, where it moved nothing. The
       two-mode lists gave 0.467 against 0.546, 0.213 against 0.252 and
       0.338 against 0.351 on the same mesh, so one run per mode does not
       settle differences of a few hundredths. The figures are in the
       Verification Plan, sections Routing against selection, 4x4x4 mesh
       and 2x2x4 mesh.
   * - Tile size
     - 249,908 cells, 36,130 flops, 193 clock gates and 63 register-file
       macros after ``make synth``, against about 60,000 cells and 40 to 60
       macros in the plan. The 256-bit request queues in
       ``bn_ni_init``, the per-slot route fields in ``bn_inport`` and the
       cost tables in ``bn_cost`` (about 4,400 flops) are the largest flop
       groups.
   * - Tile timing after placement
     - ``make synth`` meets 400 MHz with a worst slack of +221.1 ps, and
       +798.2 ps between registers, but synthesis has no wire delay. The
       worst paths start at the tier straps ``down_absent_i`` and
       ``up_absent_i``, which carry the full input budget of 750 ps although
       they never change in operation, and run through allocation into the
       input buffers' clock-gate enables. No placed timing of the whole tile
       exists. ``make pnr`` times each unit alone against the tile's port
       budgets, which does not time the paths between units.
   * - ``make pnr``
     - ``make pnr`` lays the tile out unit by unit, because the tile is far
       too large to lay out whole. ``bn_route`` and ``bn_pwr`` met every
       check (every net routed, no DRC violation, no negative setup or hold
       slack at WC and BC). ``bn_inport`` failed hold repair in clock tree
       synthesis on its port-to-macro write data. ``bn_alloc`` missed setup
       after clock tree synthesis (-47.4 ps at ``in_grant_o``, on paths that
       the unit's port budgets leave 950 ps) and was stopped in global
       routing for lack of time.
       ``bn_ni_tgt`` was not laid out, because its synthesis stopped at the
       duplicate drivers before they were fixed.
       ``bn_inport_vert``, ``bn_csr``, ``bn_vlink`` and ``bn_xbar_out`` were
       not laid out for lack of time, and ``bn_inport_local`` (35,914
       cells), ``bn_cost`` (42,340) and ``bn_ni_init`` (56,625) are over the
       35,000-cell limit used on this machine. ``make pnr`` therefore fails.
       syn/README.rst gives the figures.
   * - Gate-level run from X
     - ``make gate`` passes on the synthesized tile netlist. Every control
       output is known from
       the first cycle after reset, and a write, its read-back, a DECERR read
       and a read after the router clock gate complete in the same cycles as
       on the RTL. The run has no delays, covers one tile with no link or
       bond traffic and no power-off, and is not a run of the mesh test list.
       No routed unit netlist was run.
   * - Cover point ``CP-LK-05`` (vertical FIFO at its highest occupancy)
     - ``cp_lk_05`` asks for the crossing FIFO to hold all
       ``VLINK_FIFO_DEPTH`` (8) entries as the sender sees it, and no
       coverage run reaches it. An exploratory vlink build that counted
       each level saw 5 entries 94,217 times and 6 entries once, and never
       7 or 8. The sender writes at most one entry a cycle and the receiver
       reads one a cycle, so the count is expected to stay near the pointer
       round trip through the two synchronizers, but no bound has been
       proved. The
       miss is listed in ``dv/known_failing.txt`` as
       ``coverage/CP-LK-05``.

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
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. V[d] takes the least neighbor over the set
       for a packet entering from Local, so a router can advertise a path
       that a packet arriving through another port may not turn into. A
       scratch copy with one table per arrival port saturated at 0.653
       under uniform traffic on the 2x2x4 mesh, against 0.655 as built, and
       at 0.452 under transpose, against 0.464. No gain was seen at that
       size, and one run per pattern cannot tell the transpose difference
       from run-to-run spread. It was not measured at 4x4x4, where more
       turns are restricted. At that size cost selection saturates 0.063
       below buffer-level selection on balanced routing under uniform
       traffic, and within 0.003 of it under transpose and hotspot.
   * - Power-on fault seen once at 4x4x4
     - A first top-level run at 4x4x4, made before the register block and the
       cost network were added, answered requests issued in the first cycle
       after power-on with SLVERR and left some unanswered. No root cause is
       claimed, because the fault has not been reproduced on any tree in the
       history. Two earlier trees were rebuilt at 4x4x4 around the tile
       library with the mesh testbench of their time: the first tree with the
       4x4x4 mesh testbench, and the last tree before the stack edge was taken
       from the tier number. On both, ``poweron_first_access`` with its
       original arguments passes, and so do 62 further first-cycle runs on the
       first tree and 57 on the second (seeds 1 to 8, or 1 to 7, at the
       original quota, then ten seeds with every initiator busy from the first
       cycle at five sets of tier phases, including all at 0 and half a cycle
       apart, and on the first tree four runs from random initial state). The
       2x2x2 and 2x2x4 first-cycle runs, which once set the fault apart as a
       4x4x4 fault, were first run on later trees, so they do not point to a
       cause that needs four tiers of 16 tiles. The old trees were not built
       flat, as the runner of that time built them, because a flat 4x4x4 build
       does not fit the machine. On the current RTL
       ``mesh/poweron_first_access`` keeps the original stimulus (the same
       arguments, generator code and seeds, so every initiator issues the same
       requests), and it, ``mesh/poweron_first_access_all``,
       ``mesh/reset_first_por_all`` and the ``noc_elab_full``
       ``first_cycle_4x4x4_*`` runs pass in every landing. They also pass with
       the reset sequencer's later 2 x ``RST_LEAD`` hold after ``por_n`` taken
       out in a scratch copy, so that change is not shown to be a fix. The
       ``recover_poweron`` and ``recover_poweron_seq`` runs power the stack up
       in 63 release orders and spacings and find no second entry into
       recovery.
   * - Selection mode after a lone ``por_n``
     - Only the routing mode crosses the bond, so a tier that leaves
       ``por_n`` alone runs cost selection until software writes ``MODE``
       again. This is legal but differs from the running tiers.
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
       with both tiers on one clock only. On the mesh, the ``pwr_phase``
       runs power every router off and on across phase offsets and drift,
       and ``pwr_stale_hold`` meets a new drain while the old ``hold`` is
       still crossing (PWR-03, PWR-10), but not at a chosen cycle.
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
     - The 2x2x4 runs lower ``OFF_THRESHOLD`` to 800 (400 in the
       ``pwr_phase`` and ``pwr_reset_first`` runs) and the 4x4x4 runs
       (``make test-full``) to 4,000 through the register port, except
       ``mesh/pwr_wake_off``, which keeps the reset value. Every 2x2x4
       power-off run passes. A vertical link with an end off is judged by
       the link session rules, still from 16 cycles after the later session
       end, and links were seen to settle 9 cycles after it.
       ``pwr_wake_off``, ``pwr_random_off``, ``pwr_reset_off`` and
       ``pwr_stale_hold`` pass at 4x4x4, each run once by hand. The
       ``pwr_phase`` and ``pwr_reset_first`` runs exist only at 2x2x4.
   * - Stale ``hold`` at the top level (``PWR-10``)
     - The stale answer lasts only the two bond synchronizers, about six
       cycles after ``sleep`` falls. ``mesh_small/pwr_stale_hold`` reaches
       it only because its power controller models ramp in 100 to 300
       cycles, so the routers of the reset tier power up far apart and each
       comes up with no powered neighbor. With the default ramps of 20 to
       80 cycles they come up together, bring their links up and resend
       their cost tables, and the cover count stays 0. The read trial never
       reaches the window. The unit testbench of ``bn_pwr`` drives both hold
       inputs from one signal and cannot present a stale hold either.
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
