Known Issues
============

This list holds every feature not yet built, every missed target, every
known failing test and every weakness found and not yet fixed, each with its
reason. Work may land with entries here, but a release needs all its
features and no known data corruption or hang. Measured figures are in the
README (Measured results), which names the run behind each.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Formal proof on the 2x2x2 mesh
     - The whole mesh is checked only by bounded model checking, to 17 solver
       steps (cycle 8), before any flit crosses a tier or a 9-flit packet
       crosses a router (``mesh_bmc``, ``make formal-full``), and that proof
       has not been run on the present RTL. Conservation and
       no loss per link rest on the composition of the unit and link proofs
       instead (Verification Plan, section Composition of the proofs).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 14 26 14 26

   * - Item
     - Target
     - Best figure
     - Measured by
     - Reason and effect
   * - Vertical credit loop under fast drift
     - 8 cycles
     - 9 cycles while a drift of 1 ps every 4 cycles crosses exact clock
       alignment
     - ``make test``, ``vlink/loop_drift``
     - The receiver's synchronizer misses one pointer edge at the crossing.
       One VC still streams at the slower clock's full rate. The test is
       known failing.
   * - Balanced mode saturates below conventional mode
     - No loss (a loss is listed)
     - Balanced mode with cost selection meets 0.30 under uniform traffic,
       but saturates below conventional mode with buffer-level selection on
       every pattern and both seeds (README, Saturation rows)
     - ``SAT_SPLIT=1 make saturation``
     - Under uniform traffic the loss comes from cost selection, because
       balanced routing with buffer-level selection is within 0.01 of
       conventional routing and cost selection costs conventional routing
       as much. With the tables tied at ``COST_CLAMP`` the ties go to the
       fixed pick, which loads tiers 0 and 2 more than tiers 1 and 3, but a
       lower clamp did not raise the saturation load. Under hotspot traffic
       every mode is held near the load at which a hot tile's Local port is
       full, and the order of the modes changes between seeds. No cause is
       shown.
   * - CI run time on two cores
     - 30 minutes
     - Not measured on two cores. On eight cores with nothing beside it,
       ``.ci/run`` of the present tree took 16 min 51 s
     - ``.ci/run`` pinned to two cores
     - Nearly all of it is CPU time in Verilator, the compiler and the test
       runs, and the mutants and the test step end last. CI does not run
       ``make coverage``, which has to be run on its own.
   * - Tile size
     - About 60,000 cells and 40 to 60 macros (plan)
     - 256,954 cells, 38,231 flops, 199 clock gates, 63 register-file macros
     - ``make synth``
     - The 256-bit request queues of ``bn_ni_init``, the per-slot route
       fields of ``bn_inport`` and the cost tables of ``bn_cost`` are the
       largest flop groups. The tile cannot be laid out whole.
   * - Tile units under the tile budgets and loads
     - Within budget
     - ``bn_inport`` -69.9 ps, ``bn_alloc`` -61.1 ps, ``bn_vlink``
       -57.8 ps, each unit timed alone before placement
     - ``make synth``
     - The unit netlists come from the tile synthesis, which buffers no
       unit port for the drive and loads that ``make synth`` applies to
       it. ``bn_inport`` misses from ``grant_i``, which drives 16 cell
       pins, to the credit count of a VC, ``bn_alloc`` from
       ``out_credit_new_i`` to ``in_grant_o`` (82.6 fF) and ``bn_vlink``
       from the session flag to ``from_router.credit`` of the Up link.
       The vertical credit reaches ``bn_alloc`` through the compare of the
       returned gray count in ``bn_vlink``, and the grant reaches the VC
       state of ``bn_inport``, so the path from ``bn_vlink`` through
       ``bn_alloc`` to ``bn_inport`` crosses three units in one cycle. A
       flop on the vertical credit would add a cycle to the vertical credit
       loop, whose target is 8 cycles. The flat tile meets this path. Every
       reset path of every unit meets its budget.
   * - ``make pnr``
     - Every unit routed, no DRC violation, no negative setup or hold slack
       at WC and BC
     - ``bn_route``, ``bn_pwr`` and ``bn_csr`` pass. ``bn_inport`` -5.0 ps
       hold at BC (or -0.2 ps setup with port buffers), ``bn_alloc``
       -22.3 ps, ``bn_vlink`` -58.2 ps, ``bn_inport_vert`` -69.6 ps and
       ``bn_inport_local`` -143.1 ps setup
     - ``make pnr``, ``make pnr PNR_RETIME=1``
     - ``budgets.py`` shares a path between units by each unit's delay in
       the synthesized tile, which has no buffer trees, so a unit whose
       input fans out widely gets less time than its layout needs to buffer
       it: ``grant_i`` of the input ports into their VC state and read
       enables, and the far read pointer of ``bn_vlink`` into the select of
       the bond entry. The tables also move between tile syntheses, by up
       to 137 ps on one input. ``bn_alloc`` misses from
       ``out_credit_new_i`` to ``in_credit_o`` under an input budget that
       moved 64 ps later, and ``bn_inport_vert`` at the landing flops of a
       flit from the bond, which get about 110 ps after the input delay.
       ``bn_ni_tgt`` was laid out under earlier tables (-31.7 ps from
       ``m_rvalid`` to ``to_router_wake``, -3.0 ps hold at a register-file
       macro pin) and its build folder is gone. ``bn_xbar_out`` and
       ``bn_cost`` have no layout of the present RTL. ``bn_ni_init`` was
       stopped twice in detailed routing by the out-of-memory killer
       (17.6 GB with three threads, 15.7 GB with two), at -1.5 ps after
       global routing, and needs about 18 GB with nothing beside it.
       syn/README.rst gives every figure and path.
   * - Response progress on the 2x2x2 mesh
     - A proved bound for the response class
     - A per-router bound derived from the RTL, 142 to 165 cycles for
       9-flit packets at 4x4x4 and 778 cycles in the 2x2x2 router harness,
       composed to 1,940 cycles over the longest 2x2x2 path under
       conditions that no proof discharges inside the mesh
     - ``make formal``, ``make formal-full``
     - Only the count of response VCs granted ahead of a waiting head is
       proved by induction (``router_turns_prove``). That the owners of an
       output's response VCs send one flit a cycle between them is argued
       only, ``chosen_progress`` is bounded (entry Depth of the formal
       proofs), and the composition assumes at every router that the
       receivers return credits within their loop, the senders are eager
       and no request uses the switch. ``bn_rsp_wait_chk`` measures the
       waits in simulation (README, Response wait at one router).

Known failing tests
-------------------

These lines of ``dv/known_failing.txt`` are run and reported but do not fail
their target.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Reason
   * - ``vlink/loop_drift``
     - The vertical credit loop reaches 9 cycles while fast drift crosses
       exact clock alignment (target 8). The stream still runs at the
       slower clock's full rate.

Weaknesses found and not yet fixed
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - A response wait over its bound with no request crossing
     - A report of ``a_rsp_wait`` firing in tile (3,0,0) of the 4x4x4 mesh
       (111 cycles against a bound of 105) after a lone ``por_n`` of tier 3
       under random traffic with tier phases and drift was not reproduced
       in about 116 runs of that stimulus at 4x4x4 and 2x2x4, with seeds, phases
       and drift varied (``mesh/rsp_wait_por3_drift`` keeps one). No trace
       of that head was kept. A head also waits behind the rest of an
       earlier packet of its own input VC whose head has already left, at
       that packet's output pace, so the checker adds the cycles in which
       such a packet holds the front of the VC without sending. That charge
       can overlap the allowance for other senders when the earlier packet
       leaves on the head's own output, so the bound is looser there. The
       late-flit term comes from reasoning about non-eager senders, not from
       the trace, and an owner whose flits are present but keep losing its
       input's arbiter to another VC is still not counted.
   * - Reset checks that read the design
     - Two reset checks still read signals inside the tier, because no
       port shows what they check. ``rst_ports_*`` checks that the core
       reset follows the link reset by ``RST_LEAD`` cycles from the two
       internal resets, since every port is already closed by the link
       reset. The power-off windows of ``rst_ports_pwr_*`` read the
       horizontal links between routers of one tier.
   * - Reset pin model coverage
     - The model starts at the first rise of both pins, so the ports are
       not judged during the first power-on reset. It does not check W, or
       a ready without a request, in the first open cycle. Its register
       model knows ``ID``, ``VERSION``, ``GEOMETRY``, ``HOLD`` and
       ``COST_CFG``, and the counters and ``PWR_STATE`` only in the first
       open cycle, so other reads of an open port are not judged. The
       Interface Specification gives no reset value for the fields of
       ``STATUS``, which a read in the first open cycle samples in the last
       reset cycle, and bounds the time a tier takes to adopt the running
       ``MODE`` after ``por_n`` only approximately. The power-controller
       model takes the raw pin.
   * - Reset synchronizer placement
     - The two flops of each reset pin's synchronizer are ordinary flops.
       ASAP7 has no synchronizer cell, and no constraint keeps the two
       stages close together.
   * - Late response wait charge
     - The charge for a head held behind an earlier packet of its own VC
       reached 189 cycles at 4x4x4, so the response wait assertion is weak
       for heads behind a slow earlier packet.
   * - Depth of the formal proofs
     - The input port in its three forms, the allocator and the route
       function are proved without a depth bound (Verification Plan,
       section Unit proofs), and so are the output stage
       (``xbar_out_prove``) and the vertical link pair's credit
       conservation, flit conservation and FIFO bound at phase 0 and half a
       cycle (``vlink_prove_phase0``, ``vlink_prove_half``). Every other
       property is bounded, at these depths. The router's credit, packet,
       class and chosen-packet rules and ``chosen_progress``: 14 steps
       (cycle 6) at any of the eight nodes, and 18 steps (cycle 8) at node 0
       with every receiver draining, and every rule but ``chosen_progress``
       22 steps (cycle 10) at node 0. With ``chosen_progress``, ``abc bmc3``
       did not finish step 19 in 13 minutes (Bitwuzla in 4), and the run
       without it was stopped after 25 minutes while on step 22. With
       responses only and a model cut to the bits that the properties
       read, every rule, ``chosen_progress`` included, holds at node 0 to
       22 steps (cycle 10). A run to 30 steps, where a 9-flit packet enters
       and leaves whole, did not finish step 23, and an attempt by
       induction failed on the link monitors' rules (Verification Plan,
       section Results). No depth lets any flit wait the router's response
       bound of 778 cycles, which would take about 1,570 steps.
       The link pair's packet, class and chosen-packet rules and its bound
       of 9 cycles: 64 steps (cycle 31) at phase 0, half a cycle and with a
       late bond, which reaches the first flits after the link comes up in
       about cycle 20. With a late bond the bond conservation rules are also
       bounded at 64 steps, and ``fifo_fill`` at 80 steps (cycle 39). Drift
       is run for the FIFO occupancy only. The depth of the whole mesh is
       given under Features not yet built. A fault that needs fuller
       buffers, longer packets or more cycles in the router or the mesh is
       outside these depths.
   * - Switch allocation wait in the allocator proof
     - ``alloc_switch_prove`` assumes that a granted or high-bidding VC
       keeps its flit and credit until it moves, which the other unit
       proofs discharge only after one reset at the start. A sender or link
       restart can take them away, so ``a_sa_held_bids`` is checked only
       while the flit is offered and its output VC holds a credit.
   * - Scope of the input port proofs
     - They leave out the route fields that the port writes into a head and
       its output choice, and take a sender restart only while the VC is
       empty and between packets. The S2 read is proved with the flop model
       and, for the horizontal and vertical arrays, with formal models of
       the register-file macros written for the proofs
       (``dv/formal/bn_fv_regfile.sv``), not with the PDK's views.
   * - Response progress across the mesh
     - The composed figure of 1,940 cycles holds only where every router's
       receivers return credits within their loop, its senders are eager and
       no request uses the switch. Inside the mesh the receivers are routers,
       an upstream router sends within 100 cycles (``alloc_switch_prove``)
       and requests share the switch. In the mesh runs some response heads
       waited longer than their own router's term, and at 4x4x4 some longer
       than the whole remaining-path bound, every one while request flits
       crossed the router (README, Response wait at one router).
       ``bn_rsp_wait_chk`` fails a run only on a wait over the remaining-path
       bound during which no request crossed the router, and counts the
       others, so in mixed traffic it measures and does not judge. Because
       the upstream router or link pair is not an eager sender, the checker
       also adds to each head's bound the cycles in which an output VC of its
       output waited for late flits of its packet. The link pair proofs'
       formal receiver returns a credit two cycles after it drains a flit at
       the earliest, while ``bn_inport`` returns it in the cycle of the read,
       and the allocator's tail flag to the output stage (``sa_tail``) is
       plain wiring in no proof.
   * - Formal coverage of power, reset and modes
     - Every proof holds power management Active and resets both ends once.
       Sleep, power-off, wake, a link brought up again after a far reset,
       and the conventional and XYZ modes of the router are in no proof. The
       drifting link pair tasks ``rsp_drift`` and ``fill_drift`` in
       ``dv/formal/vlink.sby`` are in no list and have not been run. The
       tile's clamp between router and link is in no proof, and the router
       domain's release after the link, on the power controller's step, is
       timed by no proof.
   * - Link flit write into a horizontal input array
     - Every clock-gate enable of the input ports and the output stage is
       decoded from the unit's own flops, except the write of an arriving
       link flit into a horizontal or Local input array, which opens the
       array's gate from the link's valid bit in the same cycle. That bit
       leaves a flop of the neighbor tile, so it arrives early, but it
       crosses a tile boundary. Opening the arrays from the unit's own
       state instead would clock the macro wrappers' read copies on every
       port and break the 15 % enable target.
   * - Landing budget of a vertical input
     - The landing flops of a vertical input take the bond entry with
       nothing in front of them. The budget split therefore gives the link
       side nearly the whole period, and the input pins of the payload bits
       arrive at 2,382 to 2,386 ps, which leaves the flop its setup time and
       no room for wire. Their minimum delay is the 44 ps clock-to-output
       of the link's read pointer, so layout must add hold buffers on the
       same pins and cannot meet both (``bn_inport_vert`` in ``make pnr``).
       ``budgets.py`` holds an output driven from flops at 200 ps after the
       clock but has no such floor for an input that ends at flops.
   * - Cold start of the reset sequencer
     - When the sequencer's flops start random, hold an active lead and the
       power-on pulse lasts 4 cycles or less, the link reset can last 12
       cycles instead of 16. The core reset still lasts at least 10.
   * - Counterexample traces of ``abc bmc3``
     - When ``abc bmc3`` finds a failing trace on a harness with free
       inputs, SymbiYosys stops with a witness mismatch and writes no
       trace. The proof still fails, but the failure must be replayed with
       ``smtbmc`` to be read.
   * - Depth of the crossing FIFO (cover point ``CP-LK-05``)
     - ``cp_lk_05`` asks for 6 entries, the largest occupancy the link pair
       proofs find, and 6 is bounded to 80 steps only. No proof covers a
       link brought up again after a far reset or a sleep, so the FIFO keeps
       8 entries and 7 or 8 are not shown to be unreachable there.
   * - Time limits in wall time
     - Every test run has a limit of 600 s and every proof the limit in its
       list, both in wall time, so a slow or busy machine can fail a correct
       design. Builds, lint and elab run below the runs and proofs, but work
       outside ``make ci`` on the same machine can still push a run past
       its limit.
   * - Flow checker at the top level
     - ``bn_flow_chk`` judges a horizontal link that falls while its router
       runs as a neighbor's power-off, and on Up and Down a session end as
       the far router's power-off only after it read ``sleep`` = 0 in that
       session and then ``sleep`` = 1 for 5 cycles, or while the router is
       idle, so some far-tier resets seen by an idle router count as
       ``vert_off`` too. A far-tier reset during the far router's drain is
       also taken for a power-off. A tier reset that catches a draining
       router is counted with no claim on the credits. The checker runs on
       the router's gated clock. The 4x4x4 runs of ``tests_full.txt`` have
       not been run with the vertical rules.
   * - Horizontal handshake at the top level
     - ``bn_tier_link_chk`` checks rule P3 link by link, which covers every
       ``hold`` only because one ``sleep`` drives every link of a router,
       and P4 is judged at the tier ports against the bond ``hold`` only.
       The 4x4x4 power runs of ``tests_full.txt`` were not run with these
       checks.
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. V[d] takes the least neighbor over the set
       for a packet entering from Local, so a router can advertise a path
       that a packet arriving through another port may not take. A table
       per arrival port saturated at 0.483 and 0.482 in the 4x4x4 uniform
       sweep (``SAT_SPLIT=1 make saturation``), against 0.483 and 0.485
       without it, so the table stays as it is.
   * - Selection mode after a lone ``por_n``
     - Only the routing mode crosses the bond, so a tier that leaves
       ``por_n`` alone runs cost selection until software writes ``MODE``
       again. This is legal but differs from the running tiers.
   * - Mutant waivers
     - M03 (``bn_inport``) and M14 (``bn_vlink``) are waived with reasons in
       ``dv/mutants/mutants.tsv``. No eqy proof was made for M03.
   * - Sleeping neighbor in cost selection (review finding DR-17)
     - ``dr17_woken_pick`` checks one source per mesh, beside one fixed
       pick, with the awake router above as the other choice, and judges
       the choice from the flits that router routes. A fixed pick across
       the bond is not tried.
   * - Power-off across the bond
     - The two-router cases run across the bond in ``dv/unit/tile_stack``
       with both tiers on one clock only. On the mesh, the ``pwr_phase``
       runs power routers off and on across offsets and drift, and
       ``pwr_stale_hold`` meets a new drain while the old ``hold`` is still
       crossing (``PWR-03``, ``PWR-10``), but not at a chosen cycle.
   * - Stale ``hold`` at the top level (``PWR-10``)
     - The stale answer lasts only the two bond synchronizers.
       ``mesh_small/pwr_stale_hold`` reaches it only because its power
       controller models ramp in 100 to 300 cycles, and the unit
       testbench of ``bn_pwr`` drives both hold inputs from one signal.
   * - Commit-cycle cover at the top level
     - ``pwr_commit_gate`` and ``pwr_commit_off`` find the commit cycle from
       a calibration read and see it only through ``pwr_state_o`` and
       ``pctl_off_req``.
   * - Power-off runs on the mesh
     - The mesh runs lower ``OFF_THRESHOLD`` (800 or 400 at 2x2x4, 4,000 at
       4x4x4) through the register port, except ``mesh/pwr_wake_off``. The
       4x4x4 power-off runs are in ``tests_full.txt`` and have not been run
       on the present RTL, and the ``pwr_phase`` and ``pwr_reset_first`` runs exist only at
       2x2x4.
   * - Late-write check after a reset
     - The testbench cannot see inside the NI, so it takes the first rising
       ``held_busy`` on the bond as the end of recovery. An aborted write
       whose slice answered SLVERR and that lands after recovery cannot be
       told from a held one, and is allowed. The ``mesh_small`` reset runs
       have no slice errors, so the rule for a write whose slice answered
       with an error was not reached there.
   * - Register counter checks
     - Counter wrap at 2^32 is not reached in simulation. ``POISON_COUNT``
       is checked only to be 0 in runs without a reset, because the
       testbench cannot see which packets a link cut, and per-router
       ``ROUTED_FLITS`` is exact only in XYZ mode.
   * - Power-on fault seen once at 4x4x4
     - An early 4x4x4 run answered requests issued in the first cycle after
       power-on with SLVERR and left some unanswered. The fault has not
       been reproduced: ``mesh/poweron_first_access`` keeps the original
       stimulus and passes, and so do the other first-cycle runs at every
       size and the ``reset_skew`` sweeps. No cause is claimed.
   * - Tier timing
     - The tier logic is timed with the tiles as timing models
       (``make synth``), but those models do not time the tile outputs, and
       the tier's ``m_arid``, ``m_awid``, ``m_arlock`` and ``m_awlock``
       outputs have no arc and are not checked (syn/README.rst).
   * - Reset trees timed before placement only
     - The reset paths meet with an estimated buffer tree (+916.3 ps in the
       flat tile, +1,447.3 ps from the sequencer to the tile models), but
       no run times the placed tree of the tile or tier, or hold on their
       reset paths, and the tier's asynchronous reset pins are timed with
       an input delay that bounds nothing (syn/README.rst, section Reset
       nets).
   * - Gate-level run from X
     - ``make gate`` covers one flat tile with no delays, no link or bond
       traffic and no power-off, and no routed unit netlist was run.
   * - Tile power
     - ``make power`` is an estimate of the synthesized netlist. Only the
       tile's ports and a few nets take their activity from the VCD, the
       clock tree is ideal, and most of the figure comes from the PDK's
       placeholder register-file libraries.
   * - Vertical link clock at light load
     - The data path clock of a vertical link runs whenever its router's
       clock runs, which at 5% load is 99.3% to 99.9% of cycles in every
       link, the stack-end links with no partner included. It does not
       count toward the router target, but it is about a quarter of the
       whole tile's 54.81% in ``make enable-count``.
   * - Enable count run time
     - ``make enable-count`` compiles the 2x2x4 mesh in one job at -O1, and
       its largest compile unit takes about 40 minutes. The whole target
       took 62 minutes with two compile jobs beside unit layouts.
