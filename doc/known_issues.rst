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
     - Checked only by bounded model checking, to 17 solver steps (cycles 0
       to 8) on the present RTL, before any flit crosses a tier or a 9-flit
       packet crosses a router (``mesh.sby`` task ``bmc``, 8 minutes to
       build the model and 37 minutes of solver time, stopped in step 17).
       Conservation and no loss per link rest on the composition of the
       unit and link proofs instead (Verification Plan, section Composition
       of the proofs).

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
       conventional mode with buffer-level selection on every pattern and
       seed of the 4x4x4 mesh: 0.483 and 0.485 against 0.551 and 0.550
       flits/cycle/node under uniform traffic, 0.221 and 0.221 against
       0.228 and 0.228 under transpose, and 0.309 and 0.345 against 0.376
       and 0.348 under hotspot (``make saturation`` lists, one mode per
       process, two seeds). Under uniform traffic the loss comes from the
       selection, because balanced routing with buffer-level selection
       gives 0.546 and 0.541, and cost selection costs conventional routing
       about 0.05 as well. Under hotspot traffic every mode is held near the
       load at which a hot tile's Local port is full (about 0.33), and the
       order of the modes changes between seeds, so no cause is claimed
       there. Four candidate causes were measured at 4x4x4 and ruled out.
       The clamp: ``COST_CFG`` 0x0001_1B03 cut the share of router cycles at
       ``COST_CLAMP`` from 85 % to 8 % and evened the tiers' in-plane load,
       but left 0.485. Stale ranks: a rank lane per link, which cut stale
       ranks from 20 % to 69 % to 4 % to 11 % and the largest lag from 64
       cycles to 2, left uniform traffic within the list's steps (0.501 and
       0.483). The order of recomputation: recomputing neighbor-marked
       entries first gave 0.477 and 0.487. The arrival port (DR-16): a table
       per arrival port gave 0.483 and 0.482. Neither design change is in
       the RTL, because each lowered some list figure (by 0.004 to 0.027),
       and the reset values are unchanged. No cause is shown beyond the
       measured fact that the cost-to-go steers worse than the local buffer
       level under uniform traffic. With the tables tied at the clamp the
       in-plane hops between tiers 0 and 1 go to tier 0 and those between
       tiers 2 and 3 to tier 2, which carry 0.45 to 0.54 flits per link and
       cycle while tier 3 carries 0.23, but evening that out with the clamp
       setting did not raise the saturation load. The figures are in the
       Verification Plan,
       sections Routing against selection, 4x4x4 mesh and Cost table
       candidates, 4x4x4 mesh.
   * - CI run time on two cores
     - ``.ci/run`` took 36 min 23 s pinned to two cores, against the aim of
       30 minutes (Verification Plan, section CI run time). Nearly all of it
       is CPU time (4,355 s) in Verilator and the compiler and in the test
       runs, and the mutants and the test step end last. CI does not run
       ``make coverage``, which has to be run on its own.
   * - Tile size
     - 251,102 cells, 36,819 flops, 196 clock gates and 63 register-file
       macros after ``make synth`` on the present RTL, against about 60,000
       cells and 40 to 60 macros in the plan. The 256-bit request queues in
       ``bn_ni_init``, the per-slot route fields in ``bn_inport`` and the
       cost tables in ``bn_cost`` (about 4,400 flops) are the largest flop
       groups.
   * - Tile timing after placement
     - ``make synth`` on the present RTL gives +873.7 ps between registers
       on the flat tile and -57.2 ps at the link outputs (entry Tile link
       outputs), but synthesis has no wire delay. No placed timing of the
       whole tile exists. syn/README.rst gives the paths.
   * - Unit port budgets
     - ``budgets.tsv`` shares each path's slack among the units it crosses
       in proportion to their delays, after 50 ps of uncertainty per unit
       and 100 ps of wire allowance per crossing, and an output that only
       its own unit's flops drive keeps at least 200 ps, with the receiver
       taking the rest. The last ``make synth``, on the RTL before the
       vertical link change below, put 21 of the 1,723 port groups below
       the unit's synthesized delay. Timed alone against the table,
       ``bn_route``, ``bn_ni_init``, ``bn_ni_tgt``, ``bn_cost``, ``bn_pwr``
       and ``bn_inport_vert`` meet it, and ``bn_xbar_out`` (-10.6 ps),
       ``bn_inport_local`` (-12.0 ps), ``bn_inport`` (-35.5 ps),
       ``bn_alloc`` (-75.1 ps) and ``bn_vlink`` (-191.5 ps) miss it (``make
       synth``). In that RTL the vertical credit return ran through three
       units, from the router domain reset copy of ``bn_pwr`` through
       ``bn_vlink``'s gate and both allocator levels. In the present RTL
       the gate is a flop of ``bn_vlink``, loaded from ``bn_pwr``'s decode
       of the next step, so the return starts and ends at flops of
       ``bn_vlink`` and crosses only the allocator, and the link reset
       reaches only flop resets in ``bn_vlink``. ``make synth``
       and ``make pnr`` have not been run on the present RTL, and
       ``budgets.tsv`` gives the new ports (``router_rst_n_next_o``,
       ``sleep_next_o`` and the vertical link inputs they drive) estimated
       budgets until they are. The latest of these paths runs from the
       tile's arrival and idle terms through the next step of ``bn_pwr``
       into the link's sleep flop.
   * - Tile link outputs
     - A tile output to another tile settles 400 ps after the clock, the
       wire takes 100 ps and the receiving tile keeps 2,000 ps, and the
       bond's forward half settles at 900 ps (syn/README.rst, section
       Constraints). The isolation enable has one flop per link port, but on
       the present RTL the flat tile still misses by 57.2 ps on the cost
       bits, which pass a mask decoded from the neighbor's ``alive`` flop,
       and by 52.9 ps from an isolation copy that drives about 300 clamps on
       a net that is not buffered before placement. The link ``wake`` bits,
       an OR of the input ports' wake flops, settle about 70 ps past the
       port with the wire allowance.
   * - Tier timing
     - The tier logic, timed by ``make synth`` with the tiles as timing
       models, meets 400 MHz with a worst slack of +13.9 ps on the present
       RTL, at the read of a bond entry, which has 400 ps between the far
       read pointer's input delay and the entry's settle time. The tile
       models do not time the tile outputs (syn/README.rst). The strap
       ``tier_id`` may change only while ``por_n`` is asserted, so
       ``bn_tile.sdc`` times it, and the tile straps ``node_i``,
       ``up_absent_i`` and ``down_absent_i``, as false paths, with the
       reason given there. The tier's ``m_arid``, ``m_awid``, ``m_arlock``
       and ``m_awlock`` outputs (160 endpoints) are not checked, because the
       tile's timing model gives them no arc.
   * - ``make pnr``
     - ``make pnr`` lays the tile out unit by unit at full size, because
       the tile is far too large to lay out whole, and times each routed
       unit against its budgets from ``syn/budgets.tsv``. On the present
       RTL four units pass: ``bn_route``, ``bn_pwr``, ``bn_csr`` and
       ``bn_ni_tgt``. ``bn_inport`` (-13.3 ps), ``bn_alloc`` (-48.1 ps),
       ``bn_inport_vert`` (-116.7 ps setup, -64.0 ps hold) and ``bn_vlink``
       (-505.8 ps) are routed with no DRC violation and fail timing. The
       input buffers miss on the grant to their storage clock gates and
       ``bn_inport_vert`` on hold from the link flit to the macro write
       pins, ``bn_alloc`` on the vertical credit return (entry Unit port
       budgets), and ``bn_vlink`` on the tier's link reset, which reaches
       the bond's backward half straight through the unit. ``bn_xbar_out``
       (-71.8 ps after global routing) and ``bn_ni_init`` (-489.6 ps after
       global routing, from ``rst_n`` through the reset mask to
       ``s_rvalid``, and -61.1 ps hold) were stopped by the out-of-memory
       killer in detailed routing, at 11.1 GB and 12.6 GB, while other
       layouts and test runs shared the machine's 24 GB. ``bn_inport_local``
       (-155.0 ps after global routing, ``grant_i`` to a storage clock
       gate) was stopped in detailed routing for lack of time. ``bn_cost`` was
       not laid out on the present RTL, because its detailed routing did not
       fit in memory beside the other work. Every unit has had at least two
       attempts over the RTL of this and earlier trees. ``bn_vlink``,
       ``bn_alloc`` and ``bn_pwr`` changed after these layouts (entry Unit
       port budgets) and have not been laid out again. syn/README.rst gives
       every figure.
   * - ``bn_alloc`` grant path under the tile budgets
     - The arbiters grant from a priority order set by the registered mask
       and pick winners' fields with AND-OR selects. The allocator takes
       the vertical credit on a port of its own (``out_credit_new_i``) and
       completes the vertical inputs' credits itself (``in_credit_o``), so
       no logic of ``bn_router`` lies on the vertical credit return. That
       return is a path through the unit, and it misses its budget by
       75.1 ps at synthesis (entry Unit port budgets).
   * - ``bn_inport`` under the tile budgets
     - The link flit goes from ``link_flit_i`` straight to the write pins
       of the seven register-file macros, which need 50 ps of hold, plus
       the 50 ps uncertainty, so the flow is allowed one hold buffer per
       instance (``BN_REPAIR_BUFFER_PERCENT`` 100). No path passes through
       the input ports any longer: each port looks up its heads' ranks in
       the cost unit's registered table, drives ``wake_o`` from a flop and
       reports owed credits on ``owed_o``, which the router masks with the
       restart flags. At synthesis ``bn_inport`` misses its budget by
       35.5 ps (``grant_i`` to the credit due count) and
       ``bn_inport_local`` by 12.0 ps.
   * - Gate-level run from X
     - ``make gate`` passes on the flat tile netlist that ``make synth``
       made from the present RTL. Every control output is known
       from the first cycle after reset, and a write, its read-back, a
       DECERR read and a read after the router clock gate complete. The run
       has no delays, covers one tile with no link or bond traffic and no
       power-off, and is not a run of the mesh test list. No routed unit
       netlist was run.
   * - Run time of ``make formal``
     - Within the two-core ``.ci/run`` of the present tree, ``make formal``
       (23 proofs) took 10 min 25 s with one proof at a time. Every proof
       limit is in wall time (see Time limits in wall time).

Weaknesses found and not yet fixed
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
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
       22 steps (cycle 10) at node 0. None of these depths lets a 9-flit
       packet enter and leave (about 28 steps) or any flit wait its bound of
       6 cycles. With ``chosen_progress``, ``abc bmc3`` did not finish step
       19 in 13 minutes (Bitwuzla in 4), and the run without it was stopped
       after 25 minutes while on step 22. With responses only and a model
       cut to the bits that the properties read, the router at node 0
       passes 21 steps with ``abc bmc3``, and ``chosen_progress`` fails in
       step 21 (``router_rsp_only_node0``, below).
       The link pair's packet, class and chosen-packet rules and its bound
       of 9 cycles: 64 steps (cycle 31) at phase 0, half a cycle and with a
       late bond, which reaches the first flits after the link comes up in
       about cycle 20. With a late bond the bond conservation rules are also
       bounded at 64 steps, and ``fifo_fill`` at 80 steps (cycle 39). Drift
       is run for the FIFO occupancy only. The whole mesh is at 17 steps.
       A fault that needs fuller buffers, longer packets or more cycles in
       the router or the mesh is outside these depths.
   * - Switch allocation wait in the allocator proof
     - ``alloc_switch_prove`` bounds the wait from a VC's output VC grant to
       its switch grant at 100 cycles by induction, assuming that a granted
       or high-bidding VC keeps its flit and credit until it moves. The
       input port, output stage and route proofs discharge that assumption
       only within their own limit of one reset at the start. A sender
       restart can empty such a VC and a link restart can take its credit
       back, so the simulation twin ``a_sa_held_bids`` is checked only in
       cycles in which the flit is still offered and its output VC holds a
       credit.
   * - Scope of the input port proofs
     - The proofs leave out the route fields that the port writes into a
       head (``adm`` and ``pick``) and its choice of output. They take a
       sender restart only while the VC is empty and between packets, which
       is the sender's rule and is not proved here. The array is the flop
       model behind ``bn_ram_1r1w``, not the macros used under
       ``BN_ASAP7``.
   * - Response progress across the mesh
     - The 33-cycle mesh response figure (Verification Plan, section
       Response bound on the 2x2x2 mesh) is not a bound. The router's
       6-cycle bound fails in ``router_rsp_only_node0`` (``make
       formal-full``) in step 21 (cycle 10), where a response head waits
       longer than 6 cycles. The likely cause, worked out from the design
       and not read from the trace, is that whole packets of up to 9 flits
       can hold both response VCs of an output, so the bound in the harness
       is wrong rather than the RTL. The run is listed in
       ``dv/known_failing.txt``. Per router, VC allocation (14 cycles),
       switch allocation (100 cycles) and the credit return of horizontal
       and Local inputs (the next cycle, ``inport_read_credit``) are proved
       by induction. The link pair's 9-cycle bound is bounded only, the
       target NI's eager sending of an open packet and the credit return on
       Up and Down are in no proof, and no mesh bound has been derived from
       these pieces.
   * - Formal coverage of power, reset and modes
     - Every proof holds power management Active and resets both ends once
       at the start. Sleep, power-off, wake, a link brought up again after a
       far reset, and the conventional and XYZ routing modes of the router
       are in no proof. The drifting link pair was run only for the FIFO
       occupancy, in a probe that stopped at step 63 when it found 6
       entries. Its tasks ``rsp_drift`` and ``fill_drift`` in
       ``dv/formal/vlink.sby`` are in no list and have not been run. The
       link pair models a bond at most half a cycle late. The simulation
       bond model skews single bits further, and the FIFO occupancy check
       ``a_fill_max`` of 6 entries rests on the vlink runs for that case.
       The link pair proofs by induction cover phase 0 and half a cycle with
       the bond on time, and a late bond and drift are bounded only. They
       assume that a vertical router input returns its whole depth after
       reset, one credit per VC a cycle, and the output stage proof assumes
       that the S2 read returns the flit granted in S1. No proof discharges
       either, and only simulation checks the second (``a_tail_matches``).
       The link pair harness stands for the router's S2 stage and output
       register with a register of its own. That the router's announced
       S2 valid and VC reach the output register a cycle later is checked
       in ``router_rsp_any`` to 14 steps only, and the tile's clamp between
       router and link, which must pass both in the same cycle, is in no
       proof.
   * - Counterexample traces of ``abc bmc3``
     - When ``abc bmc3`` finds a failing trace on a harness with free
       inputs, SymbiYosys stops with a witness mismatch on a free input and
       writes no trace. The proof still fails, but a failure has to be
       replayed with ``smtbmc`` to see it.
   * - Depth of the crossing FIFO (cover point ``CP-LK-05``)
     - ``cp_lk_05`` asks for 6 entries as the sender sees it, the largest
       occupancy that the link pair proofs find, and ``make coverage`` on
       commit dc23653 reached it once, before the write pointer moved a
       cycle earlier. With the bond on time, at most 5 entries at phase 0 and
       4 at half a cycle are proved by induction (``vlink_prove_phase0``,
       ``vlink_prove_half``). With a late bond at half a cycle, 6 is reached
       and the bound is checked only to 80 steps. Drift reached 6 before the
       pointer moved and has not been run since. No proof covers a link brought up again after a far reset or a
       sleep, so the FIFO keeps its 8 entries (Design Description) and 7 or
       8 entries are not shown to be unreachable there.
   * - Time limits in wall time
     - Every test run has a limit of 600 s and every proof the limit in
       ``dv/formal/proofs.txt``, both in wall time, so a slow or busy
       machine can fail a correct design. On two cores, ``make ci`` with
       its old fixed job counts ran three proofs past their 1,200 s limit.
       Builds, lint and elab now run below the runs and proofs, and the job
       counts follow the core count, but work outside ``make ci`` on the
       same machine can still push a run or proof past its limit.
   * - Flow checker at the top level
     - ``bn_flow_chk`` is bound to every router in every build, and each of
       its link-down and power-off rules has a cover property and a count
       that every mesh run prints at its end. The ``mesh_small`` runs that
       power routers off fail if a rule they name was never reached. A
       horizontal link that falls while its router runs is judged as a
       neighbor's power-off. On Up and Down, ``alive`` falling while the far
       router reads ``sleep`` with the link ready is judged as the far
       router's power-off (``vert_off``), but only after 5 router cycles of
       ``sleep`` with the session up or from an idle router, because after a
       far tier's ``por_n`` the far ``sleep`` rises before the session end
       reaches the router. Some far-tier resets seen by an idle router are
       therefore counted as ``vert_off`` too. A tier reset that catches a
       router while it drains is counted at the start of the link reset, in
       ``reset_while_draining``, with no claim on the credits. The checker
       runs on the router's gated clock, so it sees a neighbor's link fall
       only because the change ungates the router. Every ``mesh_small`` run
       ran with the checker in its current form. The 4x4x4 lists were not
       run with the vertical rules, and ``make coverage`` was not run with
       their cover property outside the final ``.ci/run``.
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. V[d] takes the least neighbor over the set
       for a packet entering from Local, so a router can advertise a path
       that a packet arriving through another port may not turn into. A
       scratch copy with one table per arrival port saturated at 0.483 and
       0.482 under uniform traffic on the 4x4x4 mesh in balanced routing
       with cost selection (seeds 71 and 91), against 0.483 and 0.485 as
       built, and at 0.653 against 0.655 on the 2x2x4 mesh. No effect is
       seen, so the table stays as it is. Transpose and hotspot traffic were
       not run with the copy at 4x4x4.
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
       The ``reset_skew`` runs release ``por_n`` and ``rst_n`` at the tier
       ports one cycle at a time around the alignment, with every initiator
       of the reset tiers presenting requests from its first cycle after
       reset, and require OKAY for every request taken in each port's first
       open cycle (see the Verification Plan, section Mesh). On this tree
       every such request was answered OKAY with its data, at all 114 points
       of the twelve ``mesh_small`` runs (2,516 requests taken in a first
       open cycle). At 4x4x4 the three ``mesh`` ``reset_skew`` runs,
       ``full_reset``, ``tier_reset_0`` and ``1``, ``poweron_first_access``,
       ``poweron_first_access_all`` and ``reset_first_por_all`` all pass on
       the RTL whose initiator NI still took the end of a reset as a
       recovery entry, and pass again on the RTL that no longer does
       (``make test``, ``TESTS=mesh``). Read from the RTL, that edge marked
       only slots already injected, so a request accepted in the first cycle
       was never turned into SLVERR, and its only visible effect was an
       extra step of the epoch. It is therefore not shown to be the cause.
       The ports open 21
       rising edges after ``por_n`` rises, and 5 after an ``rst_n`` that
       rises 16 cycles or more after ``por_n``, so the two holds end in the
       same cycle at an offset of 16, which ``reset_skew_poweron_por_late``
       passes through. No run
       shows the fault, so no cause is claimed. A recovery edge inside the
       initiator NI in the first open cycle is seen at the ports only if it
       aborts or loses a request, and no run shows either.
   * - Selection mode after a lone ``por_n``
     - Only the routing mode crosses the bond, so a tier that leaves
       ``por_n`` alone runs cost selection until software writes ``MODE``
       again. This is legal but differs from the running tiers.
   * - Mutant waivers
     - M03 (bn_inport) and M14 (bn_vlink) are waived with reasons in
       ``dv/mutants/mutants.tsv``. No eqy proof was made for M03.
   * - Sleeping neighbor in cost selection (review finding DR-17)
     - ``dr17_woken_pick`` checks one selection beside a fixed pick that is
       Off and being woken, and one beside the same neighbor Off and not
       woken, for one source of each mesh (the first whose admissible set
       toward a node one step away and one tier up holds that step and
       Up, with the step as the pick). The other choice is always the
       awake router above, and a fixed pick across the bond is not tried.
       The run tells where the read went from the flits that the router
       above routes before the read reaches the slice, not from the
       router's choice itself. It passes on the 2x2x4 mesh (source 0,
       fixed pick East to node 1, 0 flits above in the woken case and 1
       in the sleeping case), and on the 4x4x4 mesh (source 0, fixed pick
       East to node 1, router above node 16, the same counts).
   * - Power-off across the bond
     - The two-router cases run across the bond in ``dv/unit/tile_stack``
       with both tiers on one clock only. On the mesh, the ``pwr_phase``
       runs power every router off and on across phase offsets and drift,
       and ``pwr_stale_hold`` meets a new drain while the old ``hold`` is
       still crossing (PWR-03, PWR-10), but not at a chosen cycle.
   * - Late-write check after a reset
     - The check is on in every mesh run. It also judges the writes still
       waiting in their NI at the reset and the writes whose slice answered
       with an error, by the rules in the Verification Plan (section Mesh),
       and names the rule of each write that it allows. In the 29 runs of
       the ``mesh_small`` list that apply a reset it judged 2,409 writes,
       allowed 274 as held in their NI through recovery and found no fault.
       None of those runs has slice errors, so the rule for a write whose
       slice answered with an error was not reached there. The ``mesh``
       list, whose reset runs have slice errors, was not run with the
       extended check, because the 4x4x4 build did not get the build lock
       in time. The testbench cannot see inside the NI, so it takes the
       first rising ``held_busy`` on the bond as the end of recovery and a
       write answered by its slice after that as held. An aborted write whose slice answered SLVERR and that lands
       after recovery therefore cannot be told apart from a held one, and
       is allowed.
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
     - ``bn_tier_link_chk`` judges rules P2 and P3 and the credit rules on
       every horizontal link from the nets between the two tiles, in every
       build that contains a tier. P3 is checked link by link, as the order
       of ``sleep`` and the far ``hold``, which implies the rule for every
       ``hold`` only because one ``sleep`` drives every link of a router.
       P4 is judged at the tier ports against the bond ``hold`` only.
       Every ``mesh_small`` run passes with these checks, and the tile
       testbenches pass with the same two P3 assertions in the tile's own
       bind. The 16 lines of the 4x4x4 per-landing list pass with them.
       The 4x4x4 power runs of ``tests_full.txt`` were not run with them.
   * - Tile power
     - ``make power`` gives 60.5 mW for one tile at 5 % load on the present
       RTL. Only the tile's ports and a few nets (5,370 pins) take their
       activity from the VCD, because the synthesized netlist is flat and
       its flops are unnamed. Every other pin uses activity that
       OpenSTA propagates, the clock tree is ideal, and 53.4 mW comes from
       the PDK's placeholder register-file libraries. The load run's VCD
       holds the whole testbench (4.7 GB for 4,000 cycles), because
       Verilator ignores the scope given to ``$dumpvars``.
   * - Runs after the shared modules
     - ``bn_due_count``, ``bn_sticky_hold``, ``bn_ni_init_slot_pick`` and
       ``bn_ram_macros`` replaced repeated logic and are meant to keep the
       behavior cycle for cycle, but no equivalence proof was made. Every
       test, the 30 mutant rows, coverage and the proofs pass with them, and
       ``make synth`` and ``make gate`` ran on the RTL of commit 3848406,
       which holds them.
