Verification Plan
=================

Bastnasite-NoC is verified at three levels. The hardest units (the route
function, the allocator, the router, the cost unit, the vertical link, both
NIs, the power controller, the recovery controller and the register block)
have testbenches of their own. Tiles, tile pairs and stacks are run at their
ports. The 2x2x4 mesh runs every top-level scenario in every CI run, and
the 4x4x4 mesh runs the acceptance cases. Bound checkers carry the
concurrent assertions into every build, SymbiYosys proves the flow rules of
the router and link units, and a mutant table tests the tests.

Every test is written from the Interface Specification, and expected values
come from a reference model or from the testbench's own scoreboard, never
from the design. Where the two disagree, the specification decides which one
is fixed.

==================================  ================================================================================================
Model                               What it gives
==================================  ================================================================================================
``dv/model/bn_ref_pkg.sv``          Transaction-level AXI behavior end to end: the outcomes a request may have, per-ID order,
                                    errors, and the recovery rules after a reset
``dv/model/bn_route_model_pkg.sv``  The routing function written from the turn rules: admissible set and fixed pick for every node,
                                    input port, destination and mode, and a search for dead ends
``dv/model/bn_cost_model_pkg.sv``   The cost-to-go entry from the neighbor copies, the admissible set and the decayed routed-flit
                                    count, and the rank of each minimal axis
``dv/common/bn_csr_map_pkg.sv``     The register map, written from the Interface Specification, section Registers
``dv/model/murphi``                 The Murphi models of the ordering protocol and the power handshake (Protocol Models)
==================================  ================================================================================================

Requirement items
-----------------

The plan refers to the acceptance items of the requirements by these labels.

========  ==============================================================================================================
Label     Item
========  ==============================================================================================================
A1        All 64 initiators run random AXI4 mixes with backpressure, errors and a full-network reset mid-traffic, and a
          shadow-memory scoreboard sees every transaction exactly once, in AXI ID order.
A2        Saturation of at least 0.30 flits/cycle/node under uniform traffic in balanced mode with cost selection, and
          the comparison against conventional mode with buffer-level selection per pattern.
A3        Zero-load latency of at most 3 cycles per horizontal hop, 6 per vertical hop and 4 at each NI.
A4        Router enables at 5 % load, gating after 2,000 idle cycles, wake penalty of at most 10 cycles, no flit lost.
A5        Traffic passes across swept and drifting tier phases, including exactly half a cycle.
R         Each reset alone, in mid-traffic, and an access in the first cycle after each reset ends.
I1        Every hop minimal and legal, admissible set never empty, no dead end, exhaustively for every node, input port
          and destination.
I2        Credits conserved, no flit lost, duplicated or interleaved within a VC.
I3        Cost tables converge to the legal hop count within 64 times the diameter in an idle network.
C1 to C4  The corner cases: wake in the commit cycle (C1), a 9-flit write behind saturated reads with a full reorder
          buffer (C2), cost saturation under hotspot load (C3), and a destination whose remaining column or row forbids
          the needed turn (C4).
========  ==============================================================================================================

Design review findings (DR-, SR-, RR-, MR-) are listed with their covering
tests in the Design Review.

Running the tests
-----------------

Each testbench has its own folder with ``tb.f``, a top module ``tb_<name>``
and a test list with one run per line. ``make test`` runs every line of
every ``tests.txt`` with Verilator and assertions on, on fixed seeds, and
``make test-full`` adds every ``tests_full.txt``. A run ends with one
``TEST PASSED`` or ``TEST FAILED`` line, and a cycle watchdog fails a run that
hangs. Tests in ``dv/known_failing.txt`` are run and reported but do not
fail the target, and each of them is in the Known Issues.

=================================  ================================================================================================
Target                             Passes when
=================================  ================================================================================================
``make test``, ``make test-full``  Every line ends in ``TEST PASSED`` or is known failing
``make formal``                    Every proof of ``dv/formal/proofs.txt`` passes within its limit or is known failing (``make
                                   formal-full``: ``proofs_full.txt``)
``make mutants-ci``                Every row of ``dv/mutants/mutants.tsv`` is killed, proved equivalent or waived with a reason
``make coverage``                  Lines and branches of ``rtl/`` at 90 % or more, every cover point hit
``make saturation``                Every sweep runs and parses, and the 4x4x4 uniform sweep in balanced mode with cost selection
                                   saturates at 0.30 or more
``make enable-count``              Router flop-cycles under enable at 5 % load are 15 % or less
``make model``                     Every Murphi model ends without error and catches every fault variant
``make lint``                      Verilator and slang report nothing, and ``scripts/regs_check.sh`` finds the register header
                                   equal to ``bn_csr``
``make elab``                      Yosys finds no unintended latch, loop, undriven or multiply driven net, and the link output and
                                   reset rules of ``scripts/elab_rules.tcl`` hold
=================================  ================================================================================================

In the Result columns below, "Pass" means that the line passed on the
present RTL with ``scripts/run_tests.sh``. "See README" marks a line whose
result on the present RTL the README records (Measured results), and "full"
marks a line of a ``tests_full.txt``.

A run whose plusargs end in ``+verilator+rand+reset+2 +verilator+seed+<n>``
starts from random initial state, so a missing or wrong reset value shows
up as a wrong result. Every other run starts with every flop at zero. The
``ni_pair`` testbench turns its assertions on after the first rising edge,
and the mesh runs pass ``+assert_after_por=1``, which turns them on after 11
rising edges of every tier clock, while every tier is still in reset.

The README (Using it) describes the build and run machinery. ``make ci``
runs ``test``, ``mutants-ci``, ``formal``, ``lint`` and ``elab`` side by
side and does not run ``make coverage``, so run ``make coverage`` (or ``make
test-coverage``) before a release and after a change to the RTL or a test
list.

CI run time
~~~~~~~~~~~

``.ci/run`` is timed on a clean clone with an empty ``HOME`` under
``/usr/bin/time -v``, on eight cores and pinned to two. The figures are in
the README (Measured results, CI run time rows).

Coverage
--------

``make coverage`` builds every unit testbench and ``mesh_small`` with line
and cover-property counters, runs every line of their ``tests.txt``, merges
the results and judges them with ``scripts/coverage_report.py``, which lists
what is uncovered in ``build/coverage/report/uncovered.txt``. A branch is
each arm of every if (an else not written included), every case item and
both arms of every ``?:``. Only ``rtl/`` is counted, the bound checkers
being judged by their cover properties. A file with an always block but no
point, an exclusion in ``dv/coverage/exclusions.txt`` that matches nothing,
a missing tool or coverage file, a figure under 90 % and a cover point at 0
all fail the target. The 4x4x4 mesh is not built for coverage, because the
route, cost and router testbenches run its modules with 4x4x4 parameters.
The figures are in the README (Measured results).

Unit testbenches
----------------

Route (dv/unit/route)
~~~~~~~~~~~~~~~~~~~~~

The testbench compares ``bn_route`` with the routing model for every node,
input port and destination of the 4x4x4 mesh.

======  ======================  ================================================================================  ======
Items   Test                    Checks                                                                            Result
======  ======================  ================================================================================  ======
I1      ``route_balanced``      Minimal, legal, non-empty, no dead end, the pick is the lowest-numbered member,   Pass
                                and the channel dependency graph of every reachable route has no cycle
I1      ``route_conventional``  The same for conventional odd-even                                                Pass
I1      ``route_xyz``           The same for XYZ, where the set has one member                                    Pass
I1, C4  ``route_corner``        Named cases where the remaining column or row forbids the turn                    Pass
======  ======================  ================================================================================  ======

Allocator (dv/unit/alloc)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ======================  =====================================================================================  ======
Items  Test                    Checks                                                                                 Result
=====  ======================  =====================================================================================  ======
I2     ``alloc_random``        Grants cycle by cycle against a model of the separable allocator, class isolation,     Pass
                               one grant per input and output
I2     ``alloc_fairness``      Round robin at both levels under full load                                             Pass
I2     ``alloc_starve``        A request head that keeps failing VC allocation does not starve the response half of   Pass
                               the Local port
I2     ``alloc_credit_clear``  Random traffic while Up and Down take back every credit for 1 to 8 cycles at a time,   Pass
                               as at a link reset, then lend their whole depth again, with the bound checker's
                               switch wait bounds on
=====  ======================  =====================================================================================  ======

Router (dv/unit/router)
~~~~~~~~~~~~~~~~~~~~~~~

======  ============================================  ==============================================================================  ==========
Items   Test                                          Checks                                                                          Result
======  ============================================  ==============================================================================  ==========
A3      ``router_latency``                            Three cycles per hop for a lone head                                            See README
I2      ``router_stream``                             One flit a cycle per output, credits conserved, the horizontal credit loop of   See README
                                                      5 cycles
I1, I2  ``router_xyz``, ``router_balanced_buffer``,   Random traffic in each mode and selection, at odd and even nodes. Every output  See README
        ``router_balanced_buffer_odd``,               is in the admissible set, ordered packets take the pick, buffer selection
        ``router_conventional_buffer``,               takes the most credits, next-hop route fields match the routing model, no flit
        ``router_conventional_buffer_even``           lost or duplicated.
I1, I2  ``router_balanced_cost``                      The testbench plays the six neighbors and sends tables in which one minimal     See README
                                                      axis is 40 cheaper toward most destinations, changed every 1,500 cycles. Each
                                                      adaptive head takes the port that the rank rule gives, ordered heads keep the
                                                      pick, and once traffic stops the sent table equals the cost model's.
I2      ``router_saturated``                          Full offered load with downstream stalls, no loss, no interleaving within a VC  See README
I2, R   ``router_reset_mid``                          Reset under traffic. Every credit counter restarts at zero and is refilled.     See README
======  ============================================  ==============================================================================  ==========

Cost unit (dv/unit/cost)
~~~~~~~~~~~~~~~~~~~~~~~~

The testbench plays the six neighbors of one ``bn_cost`` and compares each
table with the cost model once the unit has been quiet for 300 cycles. A
test fails if a table does not settle within 20,000 cycles, or if the unit
sends anything while its links are held down after a reset.

=====  ============================================  ================================================================================  ======
Items  Test                                          Checks                                                                            Result
=====  ============================================  ================================================================================  ======
I3     ``cost_recompute``, ``cost_recompute_odd``,   Bursts of random neighbor entries, then every entry against the model, in each    Pass
       ``cost_recompute_conventional``,              mode
       ``cost_recompute_xyz``
C3     ``cost_saturate``                             Neighbor values of 240 to 254 with the count at 112 and at zero. Entries          Pass
                                                     saturate at 254 and 255 is never sent.
I3     ``cost_edge_low``, ``cost_edge_high``         Corner routers with three links, edge copies never chosen                         Pass
I3     ``cost_decay``                                Steady routed counts for several shifts and clamps (clamp 0 and shift 0           Pass
                                                     included), decay to zero, random pulses
I3     ``cost_hyst_1``, ``cost_hyst_4``,             No sent entry moves by less than the threshold while the unit is busy, held       Pass
       ``cost_hyst_16``                              entries are flushed once updates stop, and the table is exact
I3, R  ``cost_resend``                               Each link goes down and up. The whole table is resent, and a copy that changed    Pass
                                                     while its link was down is refreshed.
I3     ``cost_rank``, ``cost_rank_edge``             ``rank_o`` for eight random lookups a cycle against the model, with many ties     Pass
                                                     and random sleeping neighbors
R      ``cost_reset_mid``                            Reset during updates. Nothing is sent in reset, the first rank follows the        Pass
                                                     hop-count copies, and bring-up resends.
I3     ``cost_idle``                                 After bring-up nothing is sent for 3,000 cycles and ``idle_o`` stays high         Pass
R      ``cost_random_init``,                         Random initial state, then random neighbor bursts, at node 0 too, whose all-zero  Pass
       ``cost_random_init_edge``                     start would hide a wrong reset value
=====  ============================================  ================================================================================  ======

Vertical link (dv/unit/vlink)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench joins two ``bn_vlink`` ends through a bond model, each on its
own tier clock, with router models on both sides.

======  ====================================================  ================================================================  =============
Items   Test                                                  Checks                                                            Result
======  ====================================================  ================================================================  =============
A5, I2  ``phase_0``, ``phase_quarter``, ``phase_half``,       Flits and cost entries cross in order at fixed phases, a hop of   Pass
        ``phase_three_quarters``, ``phase_lead``,             at most 5 cycles, no FIFO overflow
        ``phase_lag``
I2      ``load_full``, ``drain_slow``                         Full load with and without a slow receiver, credits conserved     Pass
A5      ``drift_forward``, ``drift_back``                     Slow phase drift in both directions                               Pass
A5      ``loop_0``, ``loop_quarter``, ``loop_half``,          Credit loop of at most 8 cycles at every fixed phase, and one VC  Pass
        ``loop_three_quarters``, ``loop_lead``, ``loop_lag``  streaming at full rate
A5      ``loop_drift``                                        The same while a drift of 1 ps every 4 cycles crosses exact       Known failing
                                                              alignment
A5      ``loop_drift_slow``                                   The same with a drift of 1 ps every 40 cycles                     Pass
R       ``random_init``, ``reset_random_init``                Random initial state, without and with link resets                Pass
R, I2   ``reset_low``, ``reset_high``, ``reset_both``,        Link down and bring-up under load. Poisoned tails close open      Pass
        ``reset_aligned_low``, ``reset_aligned_high``,        packets, the router keeps its credits while the bond counts
        ``reset_aligned_both``, ``reset_half``,               restart, and bring-up never waits for empty VCs.
        ``reset_drift``
R, I2   ``skew_traffic``, ``reset_skew_low``,                 Alive, pointer and data bits arriving a cycle apart. The staged   Pass
        ``reset_skew_high``, ``reset_skew_drift``             reset keeps a stale entry out of the running side.
R       ``reset_slow_advert``, ``reset_slow_advert_light``    A router input slow to advertise its slots after reset, under     Pass
                                                              heavy and light load
R, I2   ``reset_full_input``, ``reset_saturated``             Link resets while the receiving router input is full or drains    Pass
                                                              slowly
R, I2   ``reset_forward_poison``                              Link resets among packets that already end in a poisoned tail.    Pass
                                                              The run fails unless such a tail arrives.
R       ``reset_long_hold``, ``reset_twice``                  One end held in reset for 92 cycles, and a second reset 20        Pass
                                                              cycles after the first. The link must come up (RR-02).
R, I2   ``reset_down_head``                                   Heads sent while the link is down. The rest of each such packet   Pass
                                                              is dropped up to its tail (RR-03).
======  ====================================================  ================================================================  =============

Initiator NI (dv/unit/ni_init)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ====================================  ====================================================================================  ======
Items   Test                                  Checks                                                                                Result
======  ====================================  ====================================================================================  ======
A3      ``ni_init_latency``                   Four cycles or fewer each way                                                         Pass
A1      ``ni_init_basic``,                    Random mixes, per-ID order, packet formats, first-hop route fields                    Pass
        ``ni_init_backpressure``
A1      ``ni_init_errors``                    DECERR and over-long SLVERR in ID order, W beats consumed                             Pass
A1      ``ni_init_poison``                    Poisoned read responses and slice errors per beat                                     Pass
A1, C2  ``ni_init_full``,                     32 reads and 32 writes outstanding, AR and AW stalled while full                      Pass
        ``ni_init_full_stall``
R       ``ni_init_recover``,                  Recovery pulses, resets and their mix: the epoch advances, stale responses are        Pass
        ``ni_init_reset``, ``ni_init_mix``    discarded, aborted transactions are answered only after recovery
R       ``ni_init_hold``                      Injection hold at packet boundaries                                                   Pass
A1      ``ni_init_small_mesh``                Nodes outside a smaller mesh are unmapped                                             Pass
A1      ``ni_init_same_target``               Two IDs to two targets with delayed responses, per-ID order                           Pass
R       ``ni_init_por``                       ``por_n`` among resets and recovery pulses. The epoch restarts from its power-on      Pass
                                              value.
A1      ``ni_init_same_id_alloc_release``     The only slot of an ID released in the cycle the same ID allocates (``NO_BYPASS``,    Pass
                                              CP-NI-02)
A1      ``ni_init_release_pick``              Releases of one ID in consecutive cycles and across a ready stall                     Pass
                                              (``NO_PICK_STALL``, CP-NI-03)
I1      ``ni_init_mode_change``               Queued requests are routed again after a mode change, with injection held until the   Pass
                                              sweep ends (MR-01)
======  ====================================  ====================================================================================  ======

Target NI (dv/unit/ni_tgt)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ================================================  ================================================================================  ======
Items  Test                                              Checks                                                                            Result
=====  ================================================  ================================================================================  ======
A1     ``ni_tgt_smoke``, ``ni_tgt_random_1``,            Slice accesses and response packets against the request packets                   Pass
       ``ni_tgt_random_2``, ``ni_tgt_random_3``
A3     ``ni_tgt_latency``                                Four cycles or fewer each way                                                     Pass
A1     ``ni_tgt_aw_after_w_1``, ``ni_tgt_aw_after_w_2``  A slice that holds AWREADY until WVALID                                           Pass
A1     ``ni_tgt_errors``                                 Slice SLVERR and DECERR passed through per beat and on B                          Pass
A1, R  ``ni_tgt_poison``                                 Writes closed by a poisoned tail finish with zero-strobe beats and return the     Pass
                                                         slice's BRESP
A1     ``ni_tgt_backpressure``, ``ni_tgt_full_rate``     Stalls on every channel, and one beat a cycle sustained                           Pass
I1     ``ni_tgt_mode_balanced``, ``ni_tgt_mode_conv``,   Response first-hop route fields in each mode                                      Pass
       ``ni_tgt_mode_xyz``
R      ``ni_tgt_reset``, ``ni_tgt_reset_early``          Reset under traffic and soon after start, with the slice reset too                Pass
                                                         (``KEEP_SLICE``)
=====  ================================================  ================================================================================  ======

NI pair (dv/unit/ni_pair)
~~~~~~~~~~~~~~~~~~~~~~~~~

Both NIs back to back through router models, with a shadow memory.

=====  ================================================  ================================================================================  ======
Items  Test                                              Checks                                                                            Result
=====  ================================================  ================================================================================  ======
A1     ``ni_pair_smoke``, ``ni_pair_random_1``,          End-to-end data and order in each mode                                            Pass
       ``ni_pair_random_2``, ``ni_pair_random_3``
A1     ``ni_pair_errors``                                Unmapped, over-long and slice errors                                              Pass
A1     ``ni_pair_aw_after_w``, ``ni_pair_backpressure``  Slice and link backpressure                                                       Pass
A1     ``ni_pair_hot_lines``                             Many accesses to few lines, narrow transfers                                      Pass
A1     ``ni_pair_full_rate``                             Full outstanding counts at one request a cycle                                    Pass
R      ``ni_pair_reset``, ``ni_pair_reset_early``        Reset in mid-traffic and soon after start, from random initial state              Pass
=====  ================================================  ================================================================================  ======

Storage wrappers and registers (dv/unit/lib, dv/unit/regs)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The regs testbench runs ``bn_csr`` at 4x4 (tier 1) and at 2x2 (tier 3) at
its ports, against ``bn_csr_map_pkg``. ``make lint`` also compares the
register header with ``bn_csr`` (``scripts/regs_check.sh``).

=========  =================  ======================================================================================  ======
Items      Test               Checks                                                                                  Result
=========  =================  ======================================================================================  ======
I2         ``lib_macros``     The RAM wrappers in their flop and macro shapes against a reference array               Pass
Registers  ``regs_header``    Compiles ``include/bn_noc_regs.h`` with gcc as C99 with warnings as errors and          Pass
                              compares every offset, field, mask and reset value with ``bn_csr_map_pkg``
R          ``regs_access``    Every one of the 1,024 words against the map, every writable register, refused,         Pass
                              misaligned and partial-strobe transfers, ``ROUTE`` = 3, a ``MODE`` write without
                              ``ALL_HELD_IDLE``, transfers in reset, a write in the first cycle after ``rst_n`` and
                              a read in the first cycle after ``por_n``
R          ``regs_counters``  ``STATUS`` for all 32 input combinations, ``PWR_STATE``, and every event counter over   Pass
                              four rounds of random events, clears and a tier reset
R          ``regs_mode``      The mode merge at the ports: the reset value on leaving recovery, adoption of an        Pass
                              offered route with ``SEL`` kept, a written mode, no change by a later offer
=========  =================  ======================================================================================  ======

Recovery controller (dv/unit/recover)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench joins four ``bn_recover`` instances through their bond status.
Every tier must enter recovery after a reset event, no tier may leave while
any tier is busy, and every tier must leave in the end.

=====  ============================================  ================================================================================  ======
Items  Test                                          Checks                                                                            Result
=====  ============================================  ================================================================================  ======
R      ``recover_stack``                             A staggered power-up, a tier reset while another tier drains, back-to-back        Pass
                                                     resets and a full-network reset (CP-RS-04)
R      ``recover_exit_race``,                        A tier leaves recovery and another is reset a few cycles later, with the held     Pass
       ``recover_exit_race_held_late``,              and reset reports late by 13 cycles (RR-01)
       ``recover_exit_race_reset_late``
R      ``recover_lone_reset``,                       A lone tier reset, with the held report late (RR-01)                              Pass
       ``recover_lone_reset_held_late``
R      ``recover_mode_merge``,                       One, two and three adjacent tiers reset by ``por_n``, a reset in the middle of a  Pass
       ``recover_mode_merge_busy_late``              mode change, the whole stack, and a middle tier that reaches its quiet count
                                                     first (RR-04, RR-05, MR-03)
R      ``recover_por_pulse``                         ``por_n`` pulses of 1 to 4 cycles on both end tiers through ``bn_rst_seq``        Pass
                                                     (MR-02)
R      ``recover_poweron``, ``recover_poweron_seq``  The stack powered up 63 ways, directly and through ``bn_rst_seq``. Every tier     Pass
                                                     leaves recovery once, and the stack agrees on the mode.
=====  ============================================  ================================================================================  ======

Reset sequencer (dv/unit/rst_seq)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench drives the pins of one ``bn_rst_seq`` and closes a port-open
flop from its next values, as every tile and the register block do. The pins
change a quarter period after an edge, and the expected edges are those of
the specification (section Reset inputs).

=====  =========================  ================================================================================  ======
Items  Test                       Checks                                                                            Result
=====  =========================  ================================================================================  ======
R      ``rst_seq_edges``          Long pulses on each pin: the link reset and the port-close flop change at the     Pass
                                  3rd edge, a transfer completes at the 3rd edge and no later, the core reset
                                  follows by exactly ``RST_LEAD``, and the ports open 4 edges after an ``rst_n``
                                  release and 20 after a ``por_n`` release
R      ``rst_seq_sweep``          Pulses of 1 to 40 cycles on each pin, with the ports opening at the edge that     Pass
                                  the bounds from the fall and from the release give
R      ``rst_seq_second_fall``    A second fall of either pin at every edge of a running ``rst_n`` reset, up to     Pass
                                  the one that closes at the opening edge. The ports never open in between.
R      ``rst_seq_min_pulse``      A pulse just over one period is taken at 20 phases, and a half-period pulse       Pass
                                  between two edges is missed
=====  =========================  ================================================================================  ======

Tile rate (dv/unit/tile_rate)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_rate.sv`` times packets at the ports of eight ``bn_tile``: a row
of four on one clock and a column of four through the bond, tier k running
k times the bond phase behind tier 0. A shadow memory checks every beat and
a monitor checks framing, VC use and lent depth. A hop is timed from a head
at one tile's output to the same head at the next, and a path's limit adds
4 cycles per NI, 3 per horizontal hop and 6 per vertical hop.

======  ============================================  ================================================================================  ======
Items   Test                                          Checks                                                                            Result
======  ============================================  ================================================================================  ======
A3, A5  ``hop_phase_0``, ``hop_phase_quarter``,       One packet in flight with routers clock-gated between packets: a write and a      Pass
        ``hop_phase_half``,                           read of 1 and of 8 beats each way over 3, 1 and 0 hops in the row and the
        ``hop_phase_three_quarters``,                 column, at bond phases of 0, 625, 1,250, 1,875, 1 and 2,499 ps. Every hop and
        ``hop_phase_lead``, ``hop_phase_lag``         path within its limit.
A3, A5  ``hop_ungated_half``                          As ``hop_phase_half`` with ``GATE_THRESHOLD`` 0                                   Pass
A5, I2  ``stream_phase_0``,                           120 writes of 8 beats along the row and the column, both ways. REQ0 must carry a  Pass
        ``stream_phase_quarter``,                     flit in every cycle of a 600-cycle window on every link of the path, and every
        ``stream_phase_half``,                        line reads back as written.
        ``stream_phase_three_quarters``,
        ``stream_phase_lead``, ``stream_phase_lag``
======  ============================================  ================================================================================  ======

Top-level testbenches
---------------------

Mesh (dv/top/mesh and dv/top/mesh_small)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh testbench gives every node an AXI traffic generator
(``bn_axi_init``), a slice with random latency and backpressure
(``bn_axi_slice``), a power controller model (``bn_pctl_model``) and two AXI
port checkers, with a bond model that sets each tier's phase
(``bn_bond_model``). ``mesh`` builds it at 4x4x4 and ``mesh_small`` at 2x2x4,
from the scenarios in ``dv/top/mesh/tb_mesh_scn_*.svh``.

The initiator and the slice of a node take their tier's ``por_n`` and
``rst_n`` together, as the Integration rule of Reset inputs asks, through a
two-flop synchronizer of their own (``bn_dev_rst_sync``). They therefore
enter reset at the edge at which the tier closes its ports, and the
scoreboard drops an initiator's transactions at that edge rather than at the
fall of the pin.

The reset pin model (``tb_mesh_rst_pins.svh``) follows the edge table and
the rules for further falls in Reset inputs on each tier's own clock, and
holds the closing and opening edges in one place. The ``reset_skew``,
``reset_pulses`` and ``reset_pin_ports`` scenarios check against it that
every AXI valid and ready of the tier is 0 from the edge after the closing
edge up to the opening edge, and that every AR or AW offered in the first
cycle after the opening edge is taken. A pin change in the same time step as
a clock edge may be taken at that edge or the next, so the model runs both
ways, checks closing only where both agree, and counts the resets whose
first cycle it could not judge.

The same model judges the APB port at the edge that ends each access phase.
A transfer that ends while the ports are closed must answer PSLVERR, read 0
and change nothing. One that ends while they are open follows the access
rules, against a register model of ``ID``, ``VERSION``, ``GEOMETRY``,
``HOLD`` and ``COST_CFG`` that takes every judged write and returns ``HOLD``
to its reset value after each reset, and ``COST_CFG`` too after ``por_n``.
In the first open cycle the counters and ``PWR_STATE`` must read 0. The
bond checks of ``rst_ports_*`` and the stimulus of ``reset_first_*`` take
their edges from the model as well. Only the check that the core reset
follows the link reset by ``RST_LEAD`` cycles reads the two resets inside
the tier, because every port is already closed when the core reset is
asserted, and the power-off windows of ``rst_ports_pwr_*`` read the
horizontal links inside the tier.

The shadow-memory scoreboard accepts every outcome the Interface
Specification allows and sees every transaction exactly once, in AXI ID
order. A read exposed to a reset event is matched only up to its last beat
that is not SLVERR, and only an exposed request may be answered SLVERR for
an abort. Every write that a reset found unperformed is judged, with the
first rising ``held_busy`` on the bond after the pins rise taken as the end
of recovery:

============================================  ================================================================================
Answer                                        Fault when the write is performed at its slice
============================================  ================================================================================
None, because its own tier was reset          After the recovery of that reset ended, or after a write issued once that
                                              reset ended (Recovery, step 4)
SLVERR that the slice did not give (aborted)  After the last end of recovery before its response, after a write issued once
                                              the last reset before its response ended, or after its response (Recovery,
                                              step 4 and the rule below the steps)
The slice's OKAY                              While every tier was in recovery (Recovery, steps 2 and 3), or after a newer
                                              write of the same ID from the same initiator that the slice also answered
                                              (Ordering)
The slice's own error                         After a newer write of the same ID, as above
============================================  ================================================================================

A write accepted before a reset event but not yet injected waits in its NI
and is injected after that recovery, so a later reset event can abort or drop
it. The rules therefore judge a dropped write by the reset that dropped it,
and an aborted write by the last reset and the last end of recovery before
its response, not by the first reset that found it unperformed.

Every run also fails if an initiator has more than 32 reads or writes open.
A test name below is followed by the meshes it runs on.

======  ==================================================================  ================================================================  ==========
Items   Test                                                                Checks                                                            Result
======  ==================================================================  ================================================================  ==========
A1      ``random_fill`` (both)                                              Random mixes with errors and backpressure, responses held until   See README
                                                                            every initiator has all 32 read and 32 write slots in use
A1      ``random_s1``, ``random_s2_errors``, ``random_s3_busy`` (2x2x4)     Random mixes, with slice errors, with AWREADY held until WVALID,  See README
                                                                            and 16 IDs at full outstanding counts
A1      ``random_busy`` (4x4x4, full)                                       As ``random_s3_busy``                                             See README
A1, R   ``random_soak``, ``random_soak_errors``, ``full_reset_soak``        Quotas of 200 to 400 transactions per initiator, with errors and  See README
        (4x4x4, full)                                                       a full-network reset
A1, R   ``full_reset`` (both)                                               Full-network reset in mid-traffic with errors, then traffic from  See README
                                                                            the first cycle after reset
A1, R   ``tier_reset_0``, ``tier_reset_1``, ``tier_reset_2``,               Each tier's ``rst_n`` alone and one tier's ``por_n`` in           See README
        ``tier_reset_3`` (both), ``tier_por_2`` (2x2x4)                     mid-traffic, then traffic from the first cycle after reset
R       ``rsp_wait_por3_drift`` (4x4x4)                                     ``por_n`` of tier 3 alone in random traffic, with tier phases     Pass
                                                                            and drift, and the response wait checker on
R       ``poweron_first_access`` (both), ``poweron_first_access_all``       Traffic from the first cycle after power-on, every initiator      See README
        (4x4x4)                                                             presenting a request in that cycle in the ``_all`` run
R       ``reset_first_rst_1``, ``reset_first_por_2``,                       No AXI transfer completes and no valid leaves a closed port in    See README
        ``reset_first_rst_all`` (2x2x4), ``reset_first_por_all`` (both)     reset, an APB read at the 6th edge after the fall answers
                                                                            PSLVERR with 0, and the first open cycle takes an AXI request
                                                                            and an APB write, all timed and judged by the reset pin model
R       ``rst_ports_rst_0``, ``rst_ports_rst_1``, ``rst_ports_rst_2``,      Each tier's resets alone at swept cycles and pulse lengths, then  See README
        ``rst_ports_rst_3``, ``rst_ports_por_0``, ``rst_ports_por_1``,      seeded random. Every AXI valid and ready is 0 in every reset
        ``rst_ports_por_2``, ``rst_ports_por_3``,                           cycle, the bond status and ``alive`` hold their reset values,
        ``rst_ports_random_rst_1``, ``rst_ports_random_por_2`` (2x2x4)      the bond counts return to zero, the ports close and open at the
                                                                            edges of the reset pin model, and requests taken in the first
                                                                            cycle after a reset are answered OKAY.
R, A4   ``rst_ports_pwr_random_off``, ``rst_ports_pwr_commit_off``,         Router power-off under traffic, in the commit sweep and with a    See README
        ``rst_ports_pwr_reset_off`` (2x2x4)                                 tier reset while off. Nothing reaches a router from its commit
                                                                            to the end of its power-up reset, and no bond pointer or credit
                                                                            count moves toward it.
R       ``reset_pin_ports`` (2x2x4)                                         Both reset pins of each tier fall at five offsets across a clock  See README
                                                                            period, at offset tier phases and in mid-traffic. The ports
                                                                            close and open at the edges of the reset pin model, and some
                                                                            request is offered at a closing edge.
R       ``reset_pin_ports_busy`` (2x2x4)                                    As ``reset_pin_ports`` with traffic running from one trial into   See README
                                                                            the next, so that writes held through one reset event are
                                                                            aborted by the next
R       ``reset_write_order`` (2x2x4)                                       A write held across the reset of a tier on its path is answered   See README
                                                                            SLVERR, and a later write to the address wins (``EARLY_SLVERR``)
R       ``reset_stale_read_src``, ``reset_stale_read_dst`` (2x2x4)          An old slice answer never reaches a newer read, for a reset of    See README
                                                                            the source and of the target tier (``KEEP_SLICE``)
R       ``reset_heavy_reads`` (2x2x4)                                       Reads between tiers 0 and 2 while tier 1 resets                   See README
R       ``local_recovery``, ``local_recovery_por`` (both, full at 4x4x4)    A write held while its own tier resets, then new writes to the    See README
                                                                            address from two initiators. A later read never returns the old
                                                                            write (``LOCAL_RECOVERY``).
R       ``reset_skew_poweron_por_rst``, ``reset_skew_poweron_tier``,        Reset pins released at offsets swept a cycle at a time, pin       See README
        ``reset_skew_por_tier_busy`` (both),                                against pin, tier against tier, 1 ps either side of an edge, at
        ``reset_skew_poweron_single``, ``reset_skew_poweron_edge_after``,   offset phases and in mid-traffic. Every request taken in a first
        ``reset_skew_poweron_edge_before``, ``reset_skew_poweron_phase``,   open cycle is answered OKAY.
        ``reset_skew_rst_all_busy``, ``reset_skew_por_all_busy``,
        ``reset_skew_poweron_por_late``, ``reset_skew_pulse_por_all``,
        ``reset_skew_pulse_rst_busy`` (2x2x4)
R       ``reset_alone_rst_0``, ``reset_alone_rst_2``,                       One reset pin of one tier alone in mid-traffic, with the checks   See README
        ``reset_alone_rst_3``, ``reset_alone_por_0``,                       of ``reset_skew``
        ``reset_alone_por_1``, ``reset_alone_por_3`` (2x2x4)
R       ``reset_pulse_light_rst_0``, ``reset_pulse_stream_rst_0``,          One tier's ``rst_n`` or ``por_n`` pulsed 3 to 200 times at        See README
        ``reset_pulse_heavy_rst_1``, ``reset_pulse_pair_rst_2``,            random spacing and length, in light and heavy random traffic, in
        ``reset_pulse_pair_late_rst_2``, ``reset_pulse_pair_late_por_1``    8-beat reads held 8 deep across the bond, at offset and drifting
        (2x2x4), ``reset_pulse_por_3_phase`` (both)                         phases, and in pairs whose second fall extends the first reset,
                                                                            restarts it at its opening edge or comes after it. The ports
                                                                            close and open at the edges of the reset pin model, a request is
                                                                            taken in the first cycle after every reset, and each one is
                                                                            answered OKAY unless the tier's next reset drops it.
R       ``reset_pulse_apb_rst_1``, ``reset_pulse_apb_por_0`` (2x2x4)        As ``reset_pulse_light_rst_0`` with 40 pulses of 2 to 30 cycles,  See README
                                                                            each falling mid-cycle, and APB transfers back to back from the
                                                                            edge before the fall through the reset. Every edge from 0 to 25
                                                                            after the fall and the first open cycle of every reset carry a
                                                                            transfer that the reset pin model judges.
R       ``rinit_random_errors`` (both, full at 4x4x4), ``rinit_phase``,     From random initial state: traffic with errors, tiers at fixed    See README
        ``rinit_poweron_first`` (2x2x4)                                     and drifting phases, an access in the first cycle after power-on
A5      ``phase_half``, ``phase_sweep``, ``phase_drift`` (2x2x4)            Traffic at half a cycle, at swept phases and drifting             See README
A5      ``phase_drift_cover`` (2x2x4)                                       Drift until every bond has passed all 20 offset bins of a         See README
                                                                            period, and tier 1 exactly half a cycle from tier 0
C4, I1  ``turn_corner`` (both)                                              Fixed-path writes, then adaptive reads, between pairs whose       See README
                                                                            plane rules forbid a later turn
C2      ``write_behind_reads`` (both, full at 4x4x4)                        A 9-flit write from node 0 with its 32 read slots full and the    See README
                                                                            row saturated with reads completes, then the reads drain in ID
                                                                            order (CP-C2)
C2      ``write_behind_mesh`` (both, full at 4x4x4)                         Two same-ID 9-flit writes to the far corner against reads from    See README
                                                                            every node, node 0's read slots full
I3, C3  ``cost_convergence`` (both)                                         After a hotspot burst, every table reaches the legal hop count    See README
                                                                            within 64 times the diameter
C3, I3  ``cost_saturation`` (both)                                          Clamp 255 and shift 15, then a hotspot burst. Entries reach 254,  See README
                                                                            never 255, and recover in time.
======  ==================================================================  ================================================================  ==========

Latency method
~~~~~~~~~~~~~~

``latency_modes`` sends one read and one write at a time from node 0 along
x, y and z and to the far corner, with zero-latency slices, in each of the
five routing and selection modes, and times each one-way path from the
handshake at one port to the first valid cycle at the other. The figure per
hop is the rise over one axis divided by its hops, the longest single hop
is judged too, the figure per NI is half of the distance-0 figure less one
hop, and the far corner is judged against the sum of the bounds.

======  ==================================================  ========================================================================  ==========
Items   Test                                                Checks                                                                    Result
======  ==================================================  ========================================================================  ==========
A3      mesh ``latency_modes``, mesh_small                  Three hops in x, y and z at 4x4x4, one in x and y at 2x2x4, and the far   See README
        ``latency_modes``                                   corner, in every mode, at phase 0
A3, A5  mesh_small ``latency_modes_half``,                  The same with every bond at half a cycle, at 625, 1,875 and 2,187 ps,     See README
        ``latency_modes_sweep``, ``latency_modes_drift``,   and with three tier clocks drifting
        mesh ``latency_modes_half`` (full)
A3      mesh_small ``latency``                              Single hops with zero-latency slices                                      See README
======  ==================================================  ========================================================================  ==========

Sustained load and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``saturation`` scenario measures throughput (item A2). Each initiator
creates a transaction with probability L / 7 in every cycle, where L is the
offered load in flits per cycle per node, without waiting for the network.
One transaction in four is a write, each an INCR burst of 2, 4, 6 or 8
beats with one of 16 IDs.

=========  ==============================================================================================================
Pattern    Destination of each transaction
=========  ==============================================================================================================
uniform    Any of the other nodes, equally likely
transpose  Node (x, y, z) sends to (3 - x, 3 - y, 3 - z), the transpose of "Plane-Balanced and Deadlock-Free Adaptive
           Routing for 3D Networks-on-Chip", section 4, with coordinates from 0. At 2x2x4 it is (1 - x, 1 - y, 3 - z).
hotspot    With probability 20 % one of the four central tiles of the top tier, otherwise any other node. At 2x2x4 the
           hotspot is the whole top tier.
=========  ==============================================================================================================

Zero-load latency is the mean of 64 single transactions. Each load step
runs 500 cycles of warm-up and a 1,000-cycle window. The sweep stops at the
first step whose mean latency reaches three times zero-load and
interpolates the saturation load from the step before. The scoreboard and
every assertion stay on, and a monitor in every router (``bn_sat_mon``)
prints the share of heads with a choice, stale ranks, the count against
``COST_CLAMP`` and the link use per plane and axis. A run fails when a check
fails, when the first step does not carry its load within 20 %, when the
network does not empty, when an adaptive sweep sees no adaptive head, or at
4x4x4 when uniform traffic in balanced mode with cost selection saturates
below 0.30. A pattern on which balanced mode loses to conventional mode
prints a ``sat LOSS`` line, listed in the Known Issues.

=====  ==================================================  ========================================================================  ==========
Items  Test                                                Checks                                                                    Result
=====  ==================================================  ========================================================================  ==========
A2     mesh ``sat_uniform_target``                         Balanced mode with cost selection at 0.20 and 0.30 under uniform          See README
                                                           traffic, fails at or below 0.30
A2     mesh_small ``sat_smoke``, ``sat_smoke_patterns``    A two-step uniform sweep in both modes, and one step of each pattern in   See README
                                                           balanced mode
A2     mesh ``sat_uniform``, ``sat_transpose``,            All five modes per pattern, two seeds, at 4x4x4                           See README
       ``sat_hotspot``, ``sat_uniform_seed91``,
       ``sat_transpose_seed92``, ``sat_hotspot_seed93``
       (``make saturation``)
A2     mesh_small ``sat_uniform``, ``sat_transpose``,      The same at 2x2x4 with a 3,000-cycle window and 128 zero-load samples     See README
       ``sat_hotspot`` (``make saturation``)
=====  ==================================================  ========================================================================  ==========

Registers and run-time modes (dv/top/mesh_small)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register runs drive each tier's APB port through ``bn_apb_driver``, and
``bn_apb_chk`` checks the APB handshake on every tier in every mesh run,
PSLVERR with 0 for every failed read and for every transfer in reset
included. Expected counts come from the testbench. Every minimal path
visits the same number of routers, so the sum of ``ROUTED_FLITS`` over the
network is exact in every mode, and each router's count is exact in XYZ.

======  ==================================================================  ================================================================  ==========
Items   Test                                                                Checks                                                            Result
======  ==================================================================  ================================================================  ==========
R       ``csr_access``                                                      Reset values, undefined, misaligned and partial-strobe            See README
                                                                            transfers, every writable field, ``HOLD``, ``STATUS``, every
                                                                            ``MODE`` value, counters and clears, then ``rst_n`` and
                                                                            ``por_n`` of one and of every tier with transfers in reset
A1      ``csr_counters_balanced_cost``, ``csr_counters_balanced_buffer``,   Random traffic in each mode. ``ROUTED_FLITS``, ``DECERR_COUNT``,  See README
        ``csr_counters_conventional_cost``,                                 ``POISON_COUNT`` and ``STALE_COUNT`` at 0, ``SLEEP_CYCLES``
        ``csr_counters_conventional_buffer``, ``csr_counters_xyz_cost``,    within the cycles since its clear
        ``csr_counters_xyz_buffer``
R       ``csr_mode_change``                                                 A ``MODE`` write without the hold is refused, then six mode       See README
                                                                            changes under traffic
R       ``csr_mode_merge_por_1``, ``csr_mode_merge_por_3``,                 A lone ``por_n`` or ``rst_n`` while the others run another mode.  See README
        ``csr_mode_merge_rst_2``                                            The reset tier takes the running route, and cost selection after
                                                                            ``por_n``.
R       ``csr_mode_reset_mid``                                              ``rst_n`` of a tier in the middle of a mode change. ``MODE`` is   See README
                                                                            kept, ``STATUS.MODE_HOLD`` is set, and repeating the procedure
                                                                            completes it.
R       ``csr_stale_src``, ``csr_stale_mid``                                A read response held across ``rst_n`` of the source tier or a     See README
                                                                            tier on the path adds exactly 1 to ``STALE_COUNT``
A4, I1  ``mode_write_off``                                                  ``MODE`` written to XYZ and back with every router Off. One read  See README
                                                                            wakes exactly the routers of its path in the new mode.
======  ==================================================================  ================================================================  ==========

Other top-level testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ========================================================  ========================================================================  ==========
Items  Testbench and test                                        Checks                                                                    Result
=====  ========================================================  ========================================================================  ==========
A1     noc ``noc_smoke`` (full)                                  A short random mix through ``bn_noc``                                     See README
A1     noc_elab ``noc_elab_2x2x2``, noc_elab_z4                  The network with its flat ports at 2x2x2, 2x2x4 and 4x4x4, with directed  See README
       ``noc_elab_2x2x4``, noc_elab_full ``noc_elab_4x4x4``      writes and reads between nodes
R      noc_elab ``first_cycle_2x2x2_phase0``,                    Requests presented in the first cycle after power-on and after each       See README
       ``first_cycle_2x2x2_phase3``; noc_elab_z4                 tier's ``rst_n``, at several tier phases
       ``first_cycle_2x2x4_phase0``,
       ``first_cycle_2x2x4_phase2``,
       ``first_cycle_2x2x4_half``; noc_elab_full
       ``first_cycle_4x4x4_phase0``,
       ``first_cycle_4x4x4_phase2``, ``first_cycle_4x4x4_half``
R      axi_chk ``reset_idle``                                    Self-test of the AXI port checker: readies in the first cycle after       See README
                                                                 reset pass, and a ready held high in reset is flagged
=====  ========================================================  ========================================================================  ==========

Bound checkers
--------------

Every checker is a module under ``rtl/chk``, bound by ``rtl/chk/bn_binds.sv``
or ``rtl/chk/bn_flow_binds.sv`` and listed in ``rtl/bn_chk.f``, so it runs in
every unit, tile and mesh build that contains its unit.

=====================  ===============  ==========================================================================================
Checker                Bound to         Checks
=====================  ===============  ==========================================================================================
``bn_inport_chk``      ``bn_inport``    Slot accounting, pointers, framing in the array, the credit of a read
``bn_credit_chk``      ``bn_inport``    Input credit conservation with the real sender (``a_credit_conserved``)
``bn_alloc_chk``       ``bn_alloc``     One-hot grants, class isolation, credits, the response VC and switch wait bounds
``bn_xbar_out_chk``    ``bn_xbar_out``  VC ownership, whole packets on each link, the S2 read against the S1 grant
``bn_credit_out_chk``  ``bn_xbar_out``  The output credit count against the link (``a_credit_count``)
``bn_class_chk``       ``bn_router``    Class isolation, writes on REQ0 and reads on REQ1
``bn_flow_chk``        ``bn_router``    Credit spend and bound, framing, no duplication or loss per class, response progress, and
                                        the link-down and power-off rules below
``bn_cost_chk``        ``bn_cost``      Saturation at 254, the clamp, one pick and one send a cycle, a quiet unit when idle
``bn_vlink_chk``       ``bn_vlink``     Gray pointers and counts, FIFO bound and claims, lending rules, poisoned tails, the hold
                                        rules across the bond, the registered copies behind the credit to the router
                                        (``a_offer_same``)
``bn_vlink_fill_chk``  ``bn_vlink_tx``  FIFO occupancy of at most 6 entries as the sender sees it (``a_fill_max``)
``bn_link_chk``        ``bn_tile``      Link protocol on every link port and both NIs: credits, framing, poison
``bn_hold_chk``        ``bn_tile``      The ``sleep`` and ``hold`` rules on every link port and both NIs
``bn_tile_chk``        ``bn_tile``      Ports closed in reset, known idle status
``bn_rsp_wait_chk``    ``bn_tile``      Each response head's wait at the router against its share of the composed response bound
                                        (``a_rsp_wait``)
``bn_pwr_chk``         ``bn_pwr``       Step order, an arrival clocks its own capture (``a_arrival_clocked``), a wake yields the
                                        commit (``a_commit_yields``), no credit reaches an unpowered router
                                        (``a_no_arrival_unpowered``)
``bn_ni_init_chk``     ``bn_ni_init``   AXI and packet rules, slot use, the first hop in the current mode (``a_first_hop``), no
                                        valid or ready in reset
``bn_ni_tgt_chk``      ``bn_ni_tgt``    AXI and packet rules toward the slice and the network
``bn_csr_chk``         ``bn_csr``       Access rules, sticky registers, a mode change only while quiet (``a_mode_write_quiet``,
                                        ``a_mode_change``)
``bn_recover_chk``     ``bn_recover``   Recovery entry and exit (``a_leave_no_reset``)
``bn_rst_seq_chk``     ``bn_rst_seq``   The reset lead, the hold and the joint release
``bn_sync2_chk``       ``bn_sync2``     Gray steps, latency, known outputs
``bn_ram_1p_chk``      ``bn_ram_1p``    Known enables, addresses in range
``bn_ram_1r1w_chk``    ``bn_ram_1r1w``  Known enables and data, addresses in range, no read and write of one address
``bn_tier_link_chk``   ``bn_tier``      Every horizontal link from the nets between two tiles, one ``bn_tier_link_pair_chk`` per
                                        pair with a ``bn_link_chk`` and a ``bn_hold_chk`` per direction
=====================  ===============  ==========================================================================================

The testbench checkers are ``bn_axi_if_chk`` (AXI handshakes at every port),
``bn_apb_chk`` (APB handshakes), ``bn_route_legal_chk`` (every hop against the
routing model) and the assertions of ``bn_pctl_model`` (the power controller
handshake).

A link can go down while its router runs, and ``bn_flow_chk`` then follows
the link rules of the specification: an output whose receiver drops
``ready`` sends nothing until it returns (``no_flit_down``), an input whose
sender drops ``alive`` returns no credit (``no_credit_down``), a neighbor
that powers off finds every credit home both ways (``down_by_off``,
``off_out_home``, ``off_in_home``, ``vert_off_in_home``,
``vert_off_out_closed``) and gets nothing until it is up again with
``sleep`` = 0 (``vert_off_quiet``), and a tier reset that begins while a
neighbor drains is counted (``reset_while_draining``). A horizontal link
that came up as its neighbor committed has carried no credit either way
and counts as home (``off_unlent``). On Up and Down the end of a bond
session is taken for a power-off only when the far router read
``sleep`` = 0 in that session and then ``sleep`` = 1 for 5 cycles, or
when the router is idle, so a far tier that is reset while it wakes is
not taken for one. ``rsp_progress``
requires a response flit to leave within 16 cycles while every output holds
credit on both response VCs. Every mesh run prints how often each rule was
reached (``dv/common/bn_chk_count.cpp``), and a run fails for each rule
named in ``+flow_rules`` that was never reached.

Power management
----------------

``bn_pwr`` is checked against a model of its states, the tile, pair and
stack testbenches check the neighbor handshake at the pins, and the mesh
scenarios check the tier ports and the bond. ``dv/common/bn_pctl_model.sv``
stands in for the power controller and checks the four-phase handshake.

Power controller (dv/unit/pwr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model in ``tb_pwr.sv`` follows the nine internal states and checks every
output of ``bn_pwr`` in every cycle.

=====  ==========================  ==========================================================================================  ======
Items  Test                        Checks                                                                                      Result
=====  ==========================  ==========================================================================================  ======
A4     ``pwr_sleep_wake``          Idle count to gating, arrival and wake while gated, aborts from DRAIN and ISOLATE, the      Pass
                                   power-off handshake, wake from Off, random inputs. Fails unless every arc of the state
                                   diagram was taken.
A4     ``pwr_thresholds``          Both thresholds 0, a gate threshold of 1 and of 65,535, an off threshold of 0, adjacent     Pass
                                   thresholds, a threshold lowered while counting
C1     ``pwr_commit_gate``         Wake, arrival and busy in the cycle that would end with gating, and a wake in the first     Pass
                                   gated cycle (three cover counts)
C1     ``pwr_commit_off``          Wake and arrival in the power-off commit cycle, a wake in ISOLATE and a wake held from      Pass
                                   OFF_REQ (four cover counts)
A4     ``pwr_off_handshake``       Twelve power cycles with controller latencies of 20 to 80 cycles                            Pass
R      ``pwr_reset_states``        Reset in each of the nine states, then a wake in the first cycle after it (``PWR-11``,      Pass
                                   DR-19)
A4, R  ``pwr_random_1``,           Random inputs within the neighbor rules, with resets, at a slow and a fast pace             Pass
       ``pwr_random_2``
C1     ``pwr_stale_hold``          The answer to the old request stays up for 10 to 13 cycles after ``sleep_o`` falls, and     Pass
                                   ``sleep_o`` must not rise again until ``hold_none_i`` is 1 (``PWR-10``)
=====  ==========================  ==========================================================================================  ======

Tile (dv/unit/tile_pwr)
~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_pwr.sv`` runs one ``bn_tile`` (node 0) with a slice model, the
power controller model and four plane neighbors that are off. With
``+port_check=1`` a monitor requires every AXI valid and ready of the tile
to be 0 in every cycle in which ``por_n``, the link reset or ``rst_n`` is
asserted, the first one included, and the bond ``alive`` bits and the
horizontal ``alive`` and ``ready`` to be 0 once the reset has had one edge.

=====  ==============================  ==========================================================================================  ======
Items  Test                            Checks                                                                                      Result
=====  ==============================  ==========================================================================================  ======
A4     ``tile_gate``                   Gating after idle, the wake penalty (limit 10 cycles), a reset while gated, every clock     Pass
                                       stopped at the end
A4     ``tile_off``,                   Three power cycles with links down at the off request, each woken by a read and followed    Pass
       ``tile_off_fast``               by a write, the second with a controller that answers at once (``PWR-06``)
C1     ``tile_off_sweep``              A read presented 0 to 11 cycles after ``sleep`` rises, meeting the drain, the commit,       Pass
                                       ISOLATE, OFF_REQ and Off (``PWR-02``)
C1     ``tile_stale_hold``             The neighbors' ``hold`` stays high for 250 cycles after a wake. The tile drains only once   Pass
                                       every hold reads 0 (``PWR-10``).
R      ``tile_reset_off``,             A tile reset with the off request waiting, while Off and while power returns (``PWR-11``),  Pass
       ``tile_reset_off_ports``        then a read and a write, the second run with the port monitor
R      ``tile_reset_ports``            Resets of every kind at swept, then seeded random, cycles in mid-traffic, with the port     Pass
                                       monitor. Every request taken after a reset is answered.
R      ``tile_router_reset_ports``     Power-off, a wake by a read, and a write in the first cycle the router's links show         Pass
                                       ``alive`` again, at several controller answers, with the port monitor and the AXI port
                                       open throughout
R      ``tile_reset_ports_selftest``   The tile gets its link reset one cycle late, and the port monitor must flag the late        Pass
                                       closure
=====  ==============================  ==========================================================================================  ======

Tile pair and stack (dv/unit/tile_pair, dv/unit/tile_stack)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_pair.sv`` joins two tiles through East and West (2x1x1), and
``dv/unit/tile_stack`` stacks them through the bond (1x1x2) as the
``stack_`` tests. Every read must return the data the slice holds.

=====  ============================================  ================================================================================  ======
Items  Test                                          Checks                                                                            Result
=====  ============================================  ================================================================================  ======
C1     ``pair_abort_both``, ``stack_abort_both``     Both tiles drain together and each reads the other's slice 0 to 9 cycles after    Pass
                                                     the drain (``PWR-04``), in the stack also while the far ``hold`` is in its
                                                     synchronizer (``PWR-03``)
C1     ``pair_in_flight``, ``stack_in_flight``       A write and a read toward a tile in the cycles around its drain (``PWR-09``)      Pass
C1     ``pair_wake_beside_drain``,                   A tile woken from Off while its neighbor drains, at 16 offsets (``PWR-05``)       Pass
       ``stack_wake_beside_drain``
C1     ``pair_gated_neighbor``,                      A clock-gated tile beside a tile that powers off and back, then traffic both      Pass
       ``stack_gated_neighbor``                      ways (``PWR-07``)
C1     ``pair_both_off``, ``stack_both_off``         Both tiles off and a write from one to the other. The first is Active while the   Pass
                                                     second is still Off or Waking (``PWR-08``).
R      ``pair_reset_first``, ``stack_reset_first``   ``bn_rst_seq`` and ``bn_recover`` drive both tiles through ``rst_n`` and          Pass
                                                     ``por_n``, a reset of another tier over the bond and the router domain reset
                                                     after Off. After each, a write and a read presented in the first cycle are taken
                                                     and complete OKAY, and both epochs are as the Interface Specification states.
R      ``stack_reset_beside_off``                    One tile reset alone while the other is Off (DR-22). The reset tile comes up      Pass
                                                     and goes Off again, a recovery ends, and traffic then crosses both ways.
=====  ============================================  ================================================================================  ======

Mesh scenarios
~~~~~~~~~~~~~~

The scenarios are in ``dv/top/mesh/tb_mesh_scn_pwr.svh``,
``tb_mesh_scn_review.svh`` and ``tb_mesh_scn_dr17.svh``. The wake penalty is
the latency through sleeping routers less that of the same request behind a
warm one. A monitor checks the ``sleep`` and ``hold`` handshake on every
bond, that ``pctl_off_req`` rises only while every bond ``hold`` toward the
tile reads 1, and that a link between gated or powered-off ends stays still.

======  ==================================================================  ================================================================  ==========
Items   Test                                                                Checks                                                            Result
======  ==================================================================  ================================================================  ==========
A4      ``pwr_idle_gate`` (both)                                            After 2,000 idle cycles every tile is Clock-gated or Off and      See README
                                                                            every vertical link is still
A4      ``pwr_wake_gated`` (both, full at 4x4x4)                            Wake penalty of 10 cycles or fewer, local, one hop each way and   See README
                                                                            corner to corner
A4, I2  ``pwr_random_gate``, ``pwr_random_off`` (both, full at 4x4x4)       Random traffic in rounds with idle gaps, powered off after every  See README
                                                                            second round
C1      ``pwr_commit_gate``, ``pwr_commit_off`` (both, full at 4x4x4)       A read of the node's own slice swept across the commit cycle      See README
                                                                            keeps the router awake
C1      ``commit_neighbor_gate`` (both, full at 4x4x4),                     As ``pwr_commit_*`` with the wake arriving over a link            See README
        ``commit_neighbor_west_off``, ``commit_neighbor_below_off``
        (2x2x4, full)
A4      ``pwr_wake_off`` (both, full at 4x4x4)                              A corner-to-corner read into a mesh that is Off wakes exactly     See README
                                                                            the routers of its path
A4      ``pwr_off_path`` (both, full at 4x4x4)                              Three reads into a mesh that is Off wake the routers of the       See README
                                                                            model's paths
R       ``pwr_reset_gated`` (2x2x4), ``pwr_reset_off`` (both, full at       A tier reset while every router sleeps, traffic from the first    See README
        4x4x4)                                                              cycle after it, then gating again
R, A4   ``pwr_reset_first_gated_rst``, ``pwr_reset_first_gated_por``,       Each kind of reset while the routers outside one busy tier are    See README
        ``pwr_reset_first_gated_all``, ``pwr_reset_first_off_rst``,         Clock-gated, Off or Waking, with the first-cycle checks of
        ``pwr_reset_first_off_por``, ``pwr_reset_first_off_all``,           ``reset_first_*``
        ``pwr_reset_first_waking_rst``, ``pwr_reset_first_waking_por``,
        ``pwr_reset_first_waking_all`` (2x2x4)
A4, A5  ``pwr_phase_half``, ``pwr_phase_sweep_a``, ``pwr_phase_sweep_b``,   Bursts with idling until every router is gated or Off, at half a  See README
        ``pwr_phase_sweep_c``, ``pwr_phase_drift_fwd``,                     cycle, at swept offsets and drifting
        ``pwr_phase_drift_back`` (2x2x4)
C1      ``pwr_stale_hold`` (both, full at 4x4x4)                            Routers drain again right after a wake and a tier reset, and no   See README
                                                                            ``sleep`` rises on a ``hold`` still high (``PWR-10``)
A4      ``pwr_load`` (2x2x4, ``make enable-count``)                         Uniform traffic at 5 % load, 3:1 reads to writes                  See README
C1      ``drain_abort_writes`` (2x2x4)                                      DR-21: two 9-flit writes into node 4 on each of 14 cycles around  See README
                                                                            its ``sleep`` edge complete and read back
R       ``reset_beside_off`` (2x2x4)                                        DR-22: tier 2 reset while tier 1 is Off. Every tier leaves        See README
                                                                            recovery.
R, A4   ``off_link_recovery`` (2x2x4)                                       With every router Off, ``rst_n`` of tier 0, then ``por_n`` of     See README
                                                                            tier 1, whose routers stay awake beside Off ones. Every tier
                                                                            leaves recovery, reads ``STATUS`` with IDLE alone, and a write
                                                                            and read from tier 0 to the top tier are answered.
R, A4   ``off_reset_mode`` (2x2x4)                                          Tier resets placed at random points of a router's power-off       See README
                                                                            sequence, each followed by recovery and a read, then
                                                                            ``OFF_THRESHOLD`` 0 everywhere, IDLE in every tier, a mode
                                                                            change and one more reset that recovers
A4, I2  ``off_home_traffic_fast``, ``off_home_traffic_slow``,               Random traffic from random initiators with every router Off in    See README
        ``off_home_traffic_mode`` (2x2x4)                                   between, ``OFF_THRESHOLD`` 100, a controller that answers at
                                                                            once or in 30 to 150 cycles, every checker on, then a mode
                                                                            change
C1      ``reset_while_draining`` (2x2x4)                                    Tier 1 reset on each of 24 cycles around node 4's drain, with     See README
                                                                            its neighbors kept awake
R       ``flow_vert_reset_pulses`` (2x2x4)                                  ``rst_n`` of tier 0 pulsed 300 times 20 to 50 cycles apart under  Pass
                                                                            eight-beat reads to tier 1. No far reset is taken for a
                                                                            power-off.
C1      ``flow_off_neighbor_wake`` (2x2x4)                                  Node 5 leaves Off on each of 16 cycles around node 4's commit.    Pass
                                                                            Its links come up and go down unused (``off_unlent``).
I1      ``dr17_woken_pick`` (both)                                          DR-17: a read leaves on a fixed pick that is being woken, and     See README
                                                                            toward the awake router above when the pick is not woken
======  ==================================================================  ================================================================  ==========

Flop-cycles under enable
~~~~~~~~~~~~~~~~~~~~~~~~

``make enable-count`` counts the router's single-bit flops behind each
``bn_clk_gate`` and on the ungated clock in the tile as synthesis reads it
(``scripts/enable_flops.tcl``, ``scripts/enable_flops.py``), runs
``pwr_load`` on the 2x2x4 mesh with a counter bound to every clock gate
(``dv/common/bn_clk_gate_count.sv``), and divides the enabled flop-cycles,
the ungated flops counted in every cycle, by all router flop-cycles. It
fails when a figure cannot be obtained or the ratio is above 15 %. ``make
power`` reads the synthesized tile and the run's VCD into OpenSTA. The
figures are in the README.

Protocol model counterexamples
------------------------------

Every fault variant that a protocol model catches has a test.

========================  ========================================  ==================================================  ============
Fault                     What it breaks                            Test                                                Result
========================  ========================================  ==================================================  ============
``EARLY_SLVERR``          A write performed after its SLVERR        mesh_small ``reset_write_order``                    See README
``LOCAL_RECOVERY``        A dropped write from a reset tier lands   ``local_recovery``, ``local_recovery_por``, the     See README
                          after newer traffic                       late-write check
``KEEP_SLICE``            An old slice answer paired with a new     mesh_small ``reset_stale_read_dst``; ni_tgt         See README;
                          request                                   ``ni_tgt_reset``                                    ni_tgt Pass
``NO_BYPASS``             A tail released while the same ID         ni_init ``ni_init_same_id_alloc_release``           Pass
                          allocates
``NO_PICK_STALL``         One slot released twice                   ni_init ``ni_init_release_pick``                    Pass
``PWR-02`` to ``PWR-09``  The two-router power cases                tile_pwr, tile_pair, tile_stack                     Pass
``PWR-10``                A stale ``hold`` at DRAIN entry           pwr and mesh_small ``pwr_stale_hold`` tile_pwr      Pass; mesh
                                                                    ``tile_stale_hold``                                 See README
``PWR-11``                A reset during the power controller       pwr ``pwr_reset_states``, tile_pwr                  Pass
                          handshake                                 ``tile_reset_off``
========================  ========================================  ==================================================  ============

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal/proofs.txt`` and
``make formal-full`` those of ``dv/formal/proofs_full.txt``, outside CI, each
under the time limit of its line. A failed assertion, an unreached cover,
an error, an undecided result, a time-out and a missing solver all fail the
target, and a proof in ``dv/known_failing.txt`` is reported as ``KNOWN``.
Every proof runs with ``multiclock on``, so a clock cycle takes two solver
steps.

Harnesses
~~~~~~~~~

=====================================  ==========================================================================================
Harness                                Design under proof
=====================================  ==========================================================================================
``bn_fv_router`` (``router.sby``)      One ``bn_router`` of the 2x2x2 mesh. With ``NODE=64`` a free constant places it at any of
                                       the eight nodes. Every port facing a neighbor has a formal source and receiver, and an
                                       edge port is tied off as ``bn_tier`` ties it. Balanced routing. With ``RSP_ONLY`` every
                                       source sends responses only.
``bn_fv_vlink`` (``vlink.sby``)        Two ``bn_vlink`` joined through the bond, each on its own tier clock, in step, half a
                                       cycle apart, or drifting. With ``SKEW`` the bond arrives half a cycle late except the FIFO
                                       entry. With ``INDUCT`` it adds the invariants of the induction proofs.
``bn_fv_xbar_out`` (``xbar_out.sby``)  One ``bn_xbar_out`` with free inputs bound by the contract in section Composition of the
                                       proofs
``bn_fv_mesh`` (``mesh.sby``)          The whole 2x2x2 mesh: eight ``bn_router`` and four ``bn_vlink`` pairs on one clock, with
                                       free sources and receivers at every Local port
``bn_fv_inport`` (``inport.sby``)      One ``bn_inport`` in each tile form: horizontal (``DEPTH`` 5), vertical (``DEPTH`` 8,
                                       ``CREDIT_REG`` 0) and split Local (``SPLIT`` 1)
``bn_fv_alloc`` (``alloc.sby``)        One ``bn_alloc`` with every input free, except that the ``switch`` tasks hold the chosen
                                       input's granted VCs ready
``bn_fv_route`` (``route.sby``)        ``bn_route`` against a routing model written from the Interface Specification (section
                                       Routing)
``bn_fv_rsp_turns`` (``router.sby``)   One ``bn_alloc`` with every input free, for the count of response VC grants that a waiting
                                       head can lose
``bn_fv_ram`` (``ram.sby``)            ``bn_ram_1r1w`` at the input port's shapes with ``BN_ASAP7``, against a flop array
``bn_fv_ni_tgt`` (``ni_tgt.sby``)      ``bn_ni_tgt_rsp`` with free slice answers, contexts and sleep requests
=====================================  ==========================================================================================

The payload is cut to the header and one bit, and the ``lean`` router tasks
drop every bit outside the cone of a property. ``bn_cost`` is a stub that
draws a free rank for every lookup, so cost selection also stands for
buffer-level selection. Power management is held Active, each end is reset
once at the start, and the formal sources and receivers keep the link rules
(``dv/formal/bn_fv_pkg.sv``). The solver picks one packet to follow, so a
property of the chosen packet holds for every packet.

Properties
~~~~~~~~~~

A monitor (``bn_fv_link_mon``) on every link keeps the sender's credit count
from the link wires. Each property has a concurrent SVA form that runs in
every simulation.

=========================  ==============================================================  ========================================
Property                   Rule                                                            Concurrent SVA in simulation
=========================  ==============================================================  ========================================
``credit_conserved_in``    Router input: the source's credits, occupied slots, freed       ``a_credit_conserved``
                           slots not yet returned and a returning credit add up to the     (``bn_credit_chk``)
                           depth
``credit_conserved_out``   Router output: the counter, flits granted and not taken, the    ``a_credit_count``
                           receiver's occupied and unadvertised slots and a returning      (``bn_credit_out_chk``)
                           credit add up to its depth
``credit_spend``           A flit is sent on a VC only with a credit for it                ``credit_spend`` (``bn_flow_chk``)
``credit_bound``           The sender's count never exceeds the receiver's depth           ``credit_bound``, ``credit_bound_out``
``packet_head``            A flit on a VC with no open packet is a head                    ``packet_head``, ``a_link_head_outside``
``packet_body``            A flit on a VC with an open packet is not a head                ``packet_body``, ``a_link_body_inside``
``class_isolation``        A head travels on a VC of its own class                         ``a_class_isolation``
``write_on_req0``          A write request head travels on REQ0                            ``a_write_on_req0``
``read_on_req1``           A read request head travels on REQ1                             ``a_read_on_req1``
``chosen_once``            The chosen head crosses each link at most once                  ``flit_no_duplicate``
``chosen_order``           The chosen packet's flits cross each link on its head's VC, in  ``flit_no_duplicate``
                           order
``chosen_contiguous``      Between the chosen head and tail, every flit on that VC is the  ``packet_head``, ``packet_body``
                           chosen packet's
``chosen_left_once``       A chosen flit leaves only after it entered, and once            ``flit_no_duplicate``, ``flit_no_loss``
``chosen_progress``        A chosen response flit leaves within ``BOUND`` cycles: 778 in   ``rsp_progress``, ``a_rsp_wait``
                           the router harness, 9 of the receiving tier in the link pair
``fifo_fill``              The sender's view of its FIFO holds at most ``FILL_MAX``        ``a_fill_max`` (``bn_vlink_fill_chk``)
                           entries while the link is up
``credit_held_out``        The output stage's credits and flits in S2 and the output       ``a_credit_count``
                           register match the link
``vc_owned``               An output VC is owned from its allocation to its tail's grant,  ``a_busy_owned``, ``a_owner_single``
                           by one packet
``credit_conserved_bond``  Per direction and VC of a link pair, every credit and flit is   ``a_credit_conserved`` checks the far
                           in exactly one place, 8 in all                                  input's part
``flits_conserved_bond``   Each flit given a FIFO slot is read out once, the claimed slot  ``a_read_written``, ``a_fifo_overflow``,
                           included                                                        ``a_claim_stored``, ``a_claim_slot``
``fifo_no_overwrite``      The sender never holds more than 8 unread entries               ``a_fifo_bound``
=========================  ==============================================================  ========================================

Unit proofs
~~~~~~~~~~~

The input port, the allocator and the route function are each proved alone
by k-induction, with their neighbors as free inputs restricted to the rules
the neighbors keep. Every strengthening invariant is itself an assertion,
and one over the unit's own state is also in its bound checker. The input
port proof follows one marked flit on one VC through the slot accounting
(``inport_slots_conserved``, ``inport_read_credit``), packet framing
(``inport_packets_whole``) and its exit in order (``inport_exit``,
``inport_read_order``), but not the route fields and output choice the port
writes into a head. The allocator proof shows one-hot grants, credits and
classes (``alloc_grant_credit``, ``alloc_class_isolation``), the response VC
bound (``alloc_rsp_wait_bound``: a response VC that asks one output with a
free credited VC in 14 cycles in a row is granted) and, in the ``switch``
tasks, the switch bound (``alloc_sa_wait_bound``: a VC that owns its output
VC and bids high moves within 100 cycles). The route proof takes the node,
destination, input port and mode as free constants and shows
``route_minimal``, ``route_legal``, ``route_pick``, ``route_xyz``,
``route_injection_live``, ``route_nonempty`` and ``route_exact`` (the set is
the largest set of minimal legal directions with no dead end). The link
pair's induction invariants are in ``bn_fv_vlink`` under ``INDUCT``.

Results
~~~~~~~

Depths are in solver steps, and "Unbounded" marks a proof by k-induction.
The README gives the results of the last ``make formal`` and ``make
formal-full`` runs (Measured results, Formal proofs), and the Known Issues
the depth of each bounded proof.

===========  ==============================================================  ====================================  ==========
List         Tasks                                                           Depth                                 Result
===========  ==============================================================  ====================================  ==========
formal       ``route_prove``, ``alloc_prove``, ``alloc_switch_prove``        Unbounded                             See README
formal       ``alloc_cover``, ``alloc_switch_cover``                         16 and 30 steps                       See README
formal       ``inport_horiz_prove``, ``inport_vert_prove``,                  Unbounded                             See README
             ``inport_local_prove``, ``inport_vert_return_prove``,
             ``inport_horiz_read_prove``, ``inport_vert_read_prove``,
             ``inport_local_read_prove``
formal       ``inport_horiz_cover``, ``inport_vert_cover``,                  30 steps                              See README
             ``inport_local_cover``
formal       ``ram_horiz_prove``, ``ram_vert_prove``; ``ram_vert_cover``     Unbounded; 12 steps                   See README
formal       ``ni_tgt_prove``; ``ni_tgt_cover``                              Unbounded; 24 steps                   See README
formal       ``xbar_out_prove``; ``xbar_out_cover``                          Unbounded; 24 steps                   See README
formal       ``vlink_prove_phase0``, ``vlink_prove_half``                    Unbounded, ``fifo_fill`` at 5 and 4   See README
formal       ``vlink_cover_induct_phase0``, ``vlink_cover_phase0``           64 steps                              See README
formal       ``router_rsp_any``; ``router_cover_any``                        14 steps (cycle 6), any node; 12      See README
                                                                             steps
formal       ``router_turns_prove``; ``router_turns_cover``                  Unbounded; 16 steps                   See README
formal       ``vlink_rsp_phase0``, ``vlink_rsp_half``, ``vlink_rsp_skew``    64 steps (cycle 31)                   See README
formal       ``vlink_fill_skew_half``                                        80 steps, ``fifo_fill`` at 6          See README
formal-full  ``vlink_fill_phase0``, ``vlink_fill_skew_phase0``,              80 steps, ``fifo_fill`` at 5, 5 and   See README
             ``vlink_fill_half``                                             4
formal-full  ``vlink_fill_reached_phase0``, ``vlink_fill_reached_half``,     80 steps, covers of 5, 4 and 6        See README
             ``vlink_fill_reached_skew``
formal-full  ``vlink_bond_skew``                                             64 steps                              See README
formal-full  ``router_full_node0_eager``                                     18 steps (cycle 8), node 0            See README
formal-full  ``router_safety_node0``, ``router_rsp_only_node0``              22 steps (cycle 10), node 0           See README
formal-full  ``mesh_bmc``                                                    17 steps (cycle 8)                    See README
===========  ==============================================================  ====================================  ==========

The ``.sby`` files hold further tasks that no list runs: ``vlink_rsp_drift``,
``vlink_cover_half`` and ``vlink_fill_drift`` (the link pair drifting and a
cover at half a cycle), ``router_cover_ninth_node0_eager`` and
``router_cover_ninth_rsp_node0`` (covers of a ninth flit at node 0),
``router_rsp_whole_node0`` (the lean response proof to 30 steps, deep
enough for a 9-flit packet, which does not finish) and ``mesh_cover``.
``router_rsp_only_node0`` checks the bound of 778 cycles, which no flit can
reach within 22 steps.

FIFO occupancy
~~~~~~~~~~~~~~

The ``fill`` tasks bound the occupancy of the crossing FIFO as its sender
sees it. With the bond on time, ``vlink_prove_phase0`` and
``vlink_prove_half`` prove 5 entries at phase 0 and 4 at half a cycle in
every cycle. With a late bond at half a cycle, 6 entries are reached
(``vlink_fill_reached_skew``) and no trace of 80 steps passes 6
(``vlink_fill_skew_half``). ``a_fill_max`` checks 6 in simulation and cover
point CP-LK-05 asks for it. The FIFO keeps eight entries (Design Guide,
section Vertical links).

Composition of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh rules are proved piece by piece. Each unit or link is proved alone,
with the rules its neighbors keep at the shared wires taken as assumptions,
and each such assumption must in turn be a property proved of the neighbor.
A rule proved by induction holds in every cycle after reset, not only to a
depth. The table lists every assumption at a boundary, the proof that
assumes it (``chosen_progress`` stands for every proof of that property),
the unit that keeps it and the proof that discharges it. An assumption that the table does not
discharge stays an assumption.

==========================  ==================================================  ====================  ==================================================================
Assumed by                  Assumption                                          Kept by               Discharged by
==========================  ==================================================  ====================  ==================================================================
``xbar_out_prove``          An output VC is allocated only while free and       ``bn_alloc``          Allocator unit proof. In simulation, ``a_alloc_only_free``.
                            holding a credit (``alloc_free``)
``xbar_out_prove``          A flit is granted on VC v only with a credit for    ``bn_alloc``          Allocator unit proof. In simulation, ``a_no_send_without_credit``.
                            v, or on Up and Down a credit arriving in that
                            cycle (``grant_credit``)
``xbar_out_prove``          A granted flit's output VC is allocated to its      ``bn_alloc``,         Allocator unit proof. In simulation, ``a_send_owned``,
                            packet (``grant_owned``), the grants on one output  ``bn_inport``         ``a_head_outside_packet`` and ``a_body_inside_packet``.
                            VC form whole packets (``grant_whole``), and an
                            input wins at most one output a cycle
                            (``grant_one_input``)
``xbar_out_prove``          The flit read in S2 is the one granted in S1        ``bn_inport`` and     ``inport_horiz_read_prove``, ``inport_vert_read_prove``,
                            (``read_matches``)                                  its storage wrapper   ``inport_local_read_prove``, and ``ram_horiz_prove`` and
                                                                                                      ``ram_vert_prove`` for the macros. The allocator's wiring of the
                                                                                                      front tail flag (``sa_tail``) is in no proof. In simulation,
                                                                                                      ``a_tail_matches``, ``a_no_same_address``.
``xbar_out_prove``          A receiver returns a credit only while it holds     ``bn_inport``,        Horizontal inputs: input port proof. Up and Down:
                            one (``credit_held``)                               ``bn_vlink``, NIs     ``vlink_prove_phase0``, ``vlink_prove_half``. The NIs: not
                                                                                                      discharged.
``vlink_prove_*``           The router sends on Up or Down only with a credit   ``bn_xbar_out``       ``xbar_out_prove``
                            and keeps packets whole
``vlink_prove_*``           The S2 valid and VC brought out for Up and Down     ``bn_xbar_out``, the  ``ahead_up``, ``ahead_down`` in ``router_rsp_any`` to 14 steps.
                            reach the output register one cycle later           tile's clamp          The clamp is in no proof. In simulation, ``a_claim_flit``.
``vlink_prove_*``           The router input holds its depth and returns one    ``bn_inport``         Input port proof, and ``credit_conserved_in`` to 14 steps. The
                            credit per flit                                                           formal receiver returns a credit two cycles after it drains a flit
                                                                                                      at the earliest, while ``bn_inport`` on Up and Down returns it in
                                                                                                      the cycle of the S1 read, so the link pair proofs do not cover a
                                                                                                      receiver as fast as the RTL.
``vlink_prove_*``           A vertical router input returns its whole depth     ``bn_inport``, the    ``inport_vert_return_prove``. The harness releases its receiver
                            after reset, one credit per VC a cycle              allocator's read      with the link, while in the tile the router domain leaves reset
                            (``input_advertises``)                              strobe                later, on the power-up step, which no proof times. In simulation,
                                                                                                      ``a_owed_flag``.
``router_*``, ``vlink_*``   A head carries a destination and route fields of a  ``bn_route``          Route proof and the route testbench
                            legal minimal route                                 upstream
``chosen_progress``         Response receivers drain, because the initiator     ``bn_ni_init``        Not discharged. It is the stated assumption of the response bound.
                            reserved space before it issued
``chosen_progress``         A source of an open response packet sends its next  ``bn_ni_tgt``, the    At injection, ``ni_tgt_prove`` (``ni_tgt_eager``). Inside the mesh
                            flit whenever it holds the credit                   upstream router       not discharged as stated: the upstream router sends it within 100
                                                                                                      cycles (``alloc_switch_prove``).
``alloc_switch_prove``      An input VC granted its output VC, or bidding       ``bn_inport``,        Input port proof and ``xbar_out_prove``. In simulation,
                            high, keeps its flit and credit until it moves      ``bn_xbar_out``       ``a_sa_held_bids``, checked only while the flit is offered and its
                            (``alloc_sa_granted_bids``)                                               output VC holds a credit, because a link restart takes credits
                                                                                                      back. When the input's pick loses its credit that way, the
                                                                                                      pick may fall to a VC behind it, so ``bn_alloc_chk`` counts the
                                                                                                      losing run again from that cycle (``a_sa_streak_ranked``) and
                                                                                                      allows 24 cycles more for each such withdrawal in a wait
                                                                                                      (``a_sa_wait_ranked``, ``a_sa_wait_bound``). The withdrawal is
                                                                                                      told apart by a credit of the pick's own output VC that is gone
                                                                                                      while the pick lost and still holds its flit, because only the
                                                                                                      owner spends that VC's credits.
``alloc_switch_prove``      A head's chosen output is one of the seven ports    ``bn_inport``,        Route proof. In simulation, ``a_sa_owned_port``.
                                                                                ``bn_route``
==========================  ==================================================  ====================  ==================================================================

Every proof holds power management Active and resets each end once at the
start, and the link pair proofs by induction cover phase 0 and half a cycle
without skew or drift.

Proofs of the boundary rules
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three rules of the table above are proved by tasks of their own, by
k-induction (``smtbmc`` with Bitwuzla), and each has a cover task that shows
the harness reaches the case the rule is about.

======================  ======================================================================  ================================================
Rule                    Rule proved                                                             Tasks
======================  ======================================================================  ================================================
``input_advertises``    In the vertical form, the credit the link sees (the owed flag with the  ``inport_vert_return_prove``
                        allocator's read strobe added) is set exactly while a slot of that VC
                        is owed or read (``inport_return_owed``). Before the first flit on a
                        VC, the owed slots and the sender's credits add up to 8, with one
                        credit in each of the first 8 cycles and none after
                        (``inport_return_depth``).
``read_matches``        The flit that leaves in S2 has the tail flag the allocator saw at the   ``inport_horiz_read_prove``,
                        grant (``inport_exit_tail``), the followed flit leaves whole with only  ``inport_vert_read_prove``,
                        a head's route fields rewritten (``inport_exit_flit``), a read never    ``inport_local_read_prove``
                        meets a write on one slot (``inport_slot_apart``), and the array clock
                        runs in the cycle after every read (``inport_clock_after_read``).
``read_matches`` (RAM)  ``bn_ram_1r1w`` at the input port's shapes (20 and 32 words of the      ``ram_horiz_prove``, ``ram_vert_prove``,
                        291-bit flit) with ``BN_ASAP7``, read against a flop array under the    ``ram_vert_cover``
                        input port's access rules and clock gating: every written word matches
                        in the macros (``ram_word_match``), the read-valid flag follows the
                        read of the cycle before (``ram_valid_follows``), and the read data
                        equals the flop array's (``ram_read_match``)
Eager response source   The target NI spends only credits it holds, keeps packets whole and     ``ni_tgt_prove``, ``ni_tgt_cover``
                        sends the next flit of an open packet in the cycle after every cycle
                        in which it holds the credit (``ni_tgt_eager``)
======================  ======================================================================  ================================================

The macro views in ``dv/formal/bn_fv_regfile.sv`` follow the simulation
views of the lib testbench, and the Local input's halves stay in flops, so
the flop proof covers them. Each of these properties fails its proof on a
copy of the RTL with one matching fault.

Credit conservation and no loss, per link and VC
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

On a horizontal link, ``xbar_out_prove`` shows that the output's credit
counter plus the flits in S2 and in the output register equal the credits
the link has returned less the flits it has carried, and the input buffer
proof shows the receiving side's half of the sum. Each proof assumes of the
other only what the other proves (``credit_spend`` one way, ``credit_held``
the other), so the whole sum equals the depth in every cycle, as
``credit_conserved_out`` states it, and every flit is in one place. A
vertical link adds the link pair between the same two proofs. It counts the
flit in the output register by its claimed FIFO slot, so
``credit_conserved_bond`` holds the same terms as ``xbar_out_prove``, and
``flits_conserved_bond`` and ``fifo_no_overwrite`` show that each flit given
a slot is read exactly once. Credit conservation and no loss or duplication
therefore follow for every link and VC of the 2x2x2 mesh from proofs by
induction, within the limits of the table above. Inside a router they rest
on the input buffer proofs and on the bounded router proof.

Response bound of one router
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A router's response bound is counted from the cycle a flit is on its input
link to the cycle it is on the output link, so its zero-load value is 3. It
holds while every response receiver returns a credit within its credit
loop, every sender of an open response packet sends its next flit whenever
it holds the credit, and only responses use the switch.

=================  ============================================================  ====================================================
Symbol             Meaning                                                       Value
=================  ============================================================  ====================================================
D\ :sub:`i`        Depth of the flit's input VC                                  5 horizontal and Local, 8 on Up and Down
P                  Longest response packet, in flits                             1 to 9
N                  Inputs that can send responses to the output. A mesh output   At most 6 for a mesh output and 7 for Local, 3 and 4
                   never takes a flit back out of its own input, and the Local   in the 2x2x2 mesh
                   output takes flits from every input, because a tile can
                   address its own slice.
L\ :sub:`o`        Credit loop behind the output, from the grant that spends a   5 horizontal and Local, 8 on Up and Down, 6 at every
                   credit to the first grant that can spend it again             formal receiver
k                  Heads of whole packets still ahead of the flit in its own     0 to D\ :sub:`i` - 1
                   input VC
=================  ============================================================  ====================================================

The bound in cycles is

   B = 3 + (D\ :sub:`i` - 1) + (k + 1) x ((2N + 1) x (P + 1) + L\ :sub:`o`)

The flits ahead in the flit's own VC leave one a cycle. A head at the front
of its VC then waits for an output VC of the response class. Both response
VCs of the output may be held, and at most 2N - 1 other response VCs are
granted one of them before the head, each at most once, because the VC
arbiter moves its priority past every winner. Each of these 2N + 1 packets
sends up to P flits, one a cycle, and each hand-over can leave the output
idle for a cycle, because one VC of an output is allocated per cycle and a
speculative switch grant to a head that lost its VC sends nothing. The
released VC may wait one credit loop for a credit. Every head ahead of the
flit in its own VC waits the same way, which gives the factor k + 1.

=======================================================  =====  ===============  ==========
Case                                                     N      L\ :sub:`o`      B (cycles)
=======================================================  =====  ===============  ==========
9-flit packets, horizontal input to horizontal output    6      5                142
9-flit packets, Up or Down input to Up or Down           6      8                148
9-flit packets, Up or Down input to Local                7      5                165
Seven 1-flit packets ahead, Up or Down input to Local    7      5                1,250
2x2x2 harness, 9-flit packets, Up input to Local         4      6                106
2x2x2 harness, seven 1-flit packets ahead, Up to Local   4      6                778
=======================================================  =====  ===============  ==========

The router harness checks the last value (``BOUND`` in ``bn_fv_router``).
Only the count of 2N - 1 other winners is proved by induction. That the
owners of an output's two response VCs send one flit a cycle between them
while they hold flits and credits is argued, not proved, and the proved
switch bound gives 100 cycles per flit instead (``alloc_switch_prove``).

``router_turns_prove`` (``bn_fv_rsp_turns``) holds one ``bn_alloc`` with
every input free and the chosen response VC's head and route held from its
first request for an output VC until it is granted one. It proves that the
grants of that output's response VCs to other input VCs during the wait,
plus the chosen VC's rank among those that can ask, never exceed 2N - 1, so
no input VC wins twice ahead of a waiting head. ``router_turns_cover``
reaches a head granted after three such grants.

With ``BOUND`` set to 6, ``router_rsp_only_node0`` fails at step 21 (its
trace taken with ``smtbmc`` and Bitwuzla on the lean model without
``splitcells`` and ``splitnets``). The trace shows plain round-robin
contention for the Up output, which the formula counts, and no fault in the
RTL:

* Cycle 3: the chosen 1-flit write response enters on North, VC RSP1, for
  node 5, and selects Up.
* Cycles 4 to 7: it asks Up for a response VC in every cycle and loses to
  the Local RSP1, East RSP0, East RSP1 and North RSP0 heads, each winning
  once. In cycles 4 and 5 both of Up's response VCs are free with credits,
  but one is allocated per cycle. In cycle 5 Up's switch goes to North
  RSP0, whose VC request lost, so Up sends nothing.
* Cycles 8 and 9: a 4-flit packet from North and a 2-flit packet from East
  hold both response VCs of Up.
* Cycle 10: East's tail has left and the chosen head wins Up's RSP1, 7
  cycles after it entered. It can leave in cycle 13 at the earliest.

Response bound on the 2x2x2 mesh
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In the 2x2x2 mesh a response route has at most three hops, so it crosses
four routers, one hop being vertical. The bound counts cycles from a
response flit on the Local input link of the first router to the same flit
on the Local output link of the last. A router's term ends on its output
link, which is the next router's input link or the input of the link pair,
so the terms add with nothing between them:

   T = B(r0) + B(r1) + B(r2) + B(r3) + L + I + E

======  ========================================================  ==========================  ========================================================
Term    What it bounds                                            Cycles                      Source
======  ========================================================  ==========================  ========================================================
B(r)    Wait of a response flit at router r, from its input link  At k = 0: 82 or 85 toward   ``router_turns_prove`` for the count of VC grants a head
        to its output link (section Response bound of one         a router, 102 or 105        can lose, the rest argued from the RTL.
        router), with N = 3 toward a router and 4 toward the      toward the initiator. At k  ``router_rsp_only_node0`` checks the bound to 22 steps.
        Local output                                              = D - 1: 382, 397 or 610    In simulation, ``a_rsp_wait``.
                                                                  toward a router, 482 or
                                                                  770 toward the initiator
L       Link pair, from the flit in the sender's output register  9                           ``vlink_rsp_phase0``, ``vlink_rsp_half``, bounded to 64
        to the flit on the far router's input link, in cycles of                              steps, so only for flits that enter soon after the link
        the receiving tier                                                                    comes up
I       Injection: the target NI sends each further flit of an    0                           ``ni_tgt_prove`` (``ni_tgt_eager``), by induction
        open response packet whenever it holds the credit
E       Ejection: the initiator takes every response flit in the  0                           The stated assumption that the initiator reserves space
        cycle it arrives and returns its credit                                               before it issues. No proof covers ``bn_ni_init``.
======  ========================================================  ==========================  ========================================================

Every route of three hops has one router with a vertical output and one
with a vertical input, and its last router sends to the initiator. The
longest sum comes with the vertical hop last. With up to D - 1 heads queued
ahead at every router the composed figure is

   T = 382 + 382 + 397 + 770 + 9 = 1,940 cycles.

A flit with no head ahead of it in any input VC, behind 9-flit packets, has
354 + 9 = 363 cycles on every route of three hops.

The figure is a bound only where every term's conditions hold. The router
term assumes receivers that return every credit within L\ :sub:`o`, which
holds at the last router, whose Local output ends at the initiator. At the
other three routers the receiver is the next router's input, whose credit
waits for the S1 read of its flit and so for the next router's own outputs.
Folding the next router's bound into L\ :sub:`o` follows the acyclic channel
dependency graph of the response class backward from the NIs, so the
recursion ends, but it is not written out, and the 1,940-cycle figure holds
only under the stated condition at the first three routers. Inside the mesh
an upstream router sends the next flit of an open packet within 100 cycles
(``alloc_switch_prove``) rather than at once, and request flits on the
switch are left out of the term.

``bn_rsp_wait_chk``, bound to every ``bn_tile``, is the simulation twin of
the composition. It records every response head that arrives on a router
input with the number of heads of its VC still inside, and matches each
head that leaves an output to the oldest waiting head with the same header.
A head that leaves without having arrived fails the run. ``a_rsp_wait``
bounds a head's wait at one router by its own term B(r) for that input,
output and queue, plus the largest router term of the mesh for each router
still ahead and L for each vertical hop still ahead. The term takes every
sender of an open packet to be eager, while inside the mesh the sender is an
upstream router or a link pair, whose flits can arrive with gaps (a link pair
under drift, an upstream output shared by two VCs or short of credits). The
checker therefore follows the packet that owns each response VC of every
output and counts the cycles in which every flit of it that has arrived has
also left, up to the departure of its next flit. These cycles are the
sender's, and those of the head's output during its wait are added to its
bound. At the last router, whose receiver is the initiator and returns every
credit at once, the bound is then the term with only the sender's delay
added. The input keeps each VC in order, so a head also waits behind the
rest of an earlier packet whose head has already left, on any output. Those
flits leave at that output's pace (a receiver short of credits, or an output
shared by two VCs), while the term allows them D\ :sub:`i` - 1 cycles, one
each. The checker therefore counts, for every input VC, the cycles in which
such a packet holds the front of the VC and sends no flit, and those of the
head's VC during its wait are added to its bound as well. Heads whose wait
passes their own router term are counted but do not fail, because inside
the mesh that term's condition is not discharged. ``a_rsp_wait`` is judged only
for a head during whose wait no request flit left the router, because the
term assumes responses alone on the switch. The other heads are measured
and counted, with those over the bound. A head is judged only if no tile
was in reset, asleep, waking, or beside a sleeping or holding neighbor or a
link that is down between its arrival and its departure. At the end of a
run the checker prints the heads judged, the largest wait, the largest
share of a router term, the heads over their term and the heads that
waited while requests crossed the router, the heads whose output waited
for late flits and the heads that waited behind a packet that had left, each
with the largest such delay. The figures of the
mesh runs are in the README.

Cover points
------------

Each cover point is an SVA ``cover property`` in ``dv/coverage``, bound only
in the coverage builds, or a count that a testbench prints, as
``dv/coverage/cover_points.txt`` names. ``make coverage`` fails on a point
that is 0 or missing. The named test is the one written to reach the point,
but the count is summed over every coverage run. The result of the last
``make coverage`` run is in the README (Measured results, Test plan cover
points).

========  ==========================================================================  ================================================
ID        Event                                                                       Test
========  ==========================================================================  ================================================
CP-AX-01  A same-ID read response arrives out of order and is held                    ni_init ``ni_init_basic``, mesh ``random_fill``
CP-AX-02  AR or AW stalled with every slot of its kind in use                         ni_init ``ni_init_full``
CP-AX-03  NI-generated DECERR waits behind an older request of its ID                 ni_init ``ni_init_errors``
CP-AX-04  W valid before its AW is accepted                                           ni_init ``ni_init_backpressure``
CP-AX-05  Exclusive access completed OKAY                                             ni_pair ``ni_pair_random_1``
CP-NI-01  Slice holds AWREADY until WVALID                                            ni_tgt ``ni_tgt_aw_after_w_1``
CP-NI-02  Release of an ID's only slot in the cycle the same ID allocates (count      ni_init ``ni_init_same_id_alloc_release``
          printed by ``tb_ni_init``)
CP-NI-03  An ID released in two consecutive cycles (count printed by ``tb_ni_init``)  ni_init ``ni_init_release_pick``
CP-LK-01  A VC's credit count reaches zero and recovers                               router ``router_saturated``
CP-LK-02  A downstream VC holds one packet's tail and the next packet's head          router ``router_stream``
CP-LK-03  Poisoned tail on a write request and on a read response                     vlink ``reset_low``, mesh_small ``tier_reset_1``
CP-LK-04  Bring-up with flits still in the receiver's VCs                             vlink ``reset_half``
CP-LK-05  Vertical FIFO at 6 entries as the sender sees it (section FIFO occupancy)   vlink ``reset_skew_high``
CP-RT-01  Adaptive selection takes a port other than the pick                         router ``router_balanced_buffer``
CP-RT-02  A selection tie resolved to the pick                                        router ``router_balanced_buffer``
CP-RS-01  AXI request presented in the first cycle after reset                        mesh_small ``tier_reset_0``, ni_pair
                                                                                      ``ni_pair_reset``
CP-RS-02  Stale response discarded                                                    mesh_small ``reset_stale_read_src``
CP-RS-03  Poisoned response with the current epoch answered SLVERR                    ni_init ``ni_init_poison``
CP-RS-04  Reset event seen by a tier already in recovery                              recover ``recover_stack``
CP-C2     A 9-flit write waits behind saturated reads while the initiator's reorder   mesh ``write_behind_reads``
          buffer is full
========  ==========================================================================  ================================================

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults over the ten units, drawn
by ``make mutants-draw`` as ``dv/mutants/README.rst`` describes. ``make
mutants-ci`` applies each fault to a copy of the tree and runs the tests its
row names. A row passes when its fault is killed, or when it survives with
status ``equivalent`` (proved by the Yosys SAT miter in ``dv/mutants/eqy``)
or ``waived`` with a reason. The Status column is the table's, and the README
gives the result of the last ``make mutants-ci`` run.

=============  ===============================  ========================================================  ===========================
Row            File                             Test                                                      Status
=============  ===============================  ========================================================  ===========================
M01            ``rtl/router/bn_inport.sv``      router ``router_stream``, ``router_balanced_buffer``      Killed
M03            ``rtl/router/bn_inport.sv``      router ``router_stream``, ``router_balanced_buffer``      Waived
M04, M05       ``rtl/router/bn_route.sv``       route ``route_balanced``                                  Killed
M06            ``rtl/router/bn_route.sv``       route ``route_balanced``, ``route_xyz``                   Killed
M08, M26       ``rtl/router/bn_alloc.sv``       alloc ``alloc_random``                                    Killed
M37            ``rtl/router/bn_alloc_rr.sv``    alloc ``alloc_random``                                    Killed
M10, M11       ``rtl/router/bn_xbar_out.sv``    router ``router_stream``                                  Killed
M39            ``rtl/router/bn_xbar_out.sv``    router ``router_latency``                                 Killed
M14            ``rtl/vlink/bn_vlink_rx.sv``     vlink ``load_full``                                       Waived
M15            ``rtl/vlink/bn_vlink_ctrl.sv``   vlink ``load_full``                                       Killed
M38            ``rtl/vlink/bn_vlink_tx.sv``     vlink ``load_full``                                       Killed
M16, M17       ``rtl/ni/bn_ni_init_rd.sv``      ni_init ``ni_init_mix``                                   Killed
M18            ``rtl/ni/bn_ni_init_inject.sv``  ni_init ``ni_init_mix``                                   Killed
M20, M28       ``rtl/ni/bn_ni_tgt_req.sv``      ni_tgt ``ni_tgt_random_1``                                Killed
M21            ``rtl/ni/bn_ni_tgt_rsp.sv``      ni_tgt ``ni_tgt_random_1``                                Killed
M22            ``rtl/router/bn_inport.sv``      router ``router_stream``, ``router_balanced_cost``        Killed
M23, M25       ``rtl/router/bn_cost.sv``        router ``router_balanced_cost`` (M23), cost               Killed
                                                ``cost_random_init_edge`` (M25)
M24            ``rtl/router/bn_cost.sv``        router ``router_balanced_cost``                           Equivalent
                                                                                                          (``dv/mutants/eqy/m24.ys``)
M29, M30, M35  ``rtl/pwr/bn_pwr.sv``            pwr ``pwr_sleep_wake``                                    Killed
M32, M33       ``rtl/csr/bn_csr.sv``            regs ``regs_access``                                      Killed
M34            ``rtl/csr/bn_csr.sv``            regs ``regs_mode``                                        Killed
=============  ===============================  ========================================================  ===========================

The reasons for M03 and M14 are in the table's ``reason`` column.

What is not verified
--------------------

* Sleep, power-off, wake, a link brought up again after a far reset, and the
  conventional and XYZ modes of the router are in no proof. The router and
  the whole mesh are proved only to shallow bounded depths.
* The response bound composed for the 2x2x2 mesh is conditional (section
  Response bound on the 2x2x2 mesh), and no proof covers ``bn_ni_init``.
* The ``tests_full.txt`` lines are run by ``make test-full``, outside CI.
* The 4x4x4 mesh is not built for coverage.
* The Known Issues give every missed target and weakness with its reason.
