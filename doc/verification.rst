Verification Plan
=================

Bastnasite-NoC is verified at three levels. The hardest units (the route
function, the allocator, the router, the cost unit, the vertical link, both
NIs, the power controller, the recovery controller and the register block)
have testbenches of their own. Tiles, tile pairs and stacks are run at their
ports. The 2x2x4 mesh runs every top-level scenario on every landing, and
the 4x4x4 mesh runs the acceptance cases. Bound checkers carry the
concurrent assertions into every build, SymbiYosys proves the flow rules of
the router and link units, and a mutant table tests the tests.

Every test is written from the Interface Specification, and expected values
come from a reference model or from the testbench's own scoreboard, never
from the design. Where the two disagree, the specification decides which one
is fixed.

.. table:: Reference models

   ==================================  ============================================================================
   Model                               What it gives
   ==================================  ============================================================================
   ``dv/model/bn_ref_pkg.sv``          Transaction-level AXI behavior end to end: the outcomes a request may have,
                                       per-ID order, errors, and the recovery rules after a reset
   ``dv/model/bn_route_model_pkg.sv``  The routing function written from the turn rules: admissible set and fixed
                                       pick for every node, input port, destination and mode, and a search for dead
                                       ends
   ``dv/model/bn_cost_model_pkg.sv``   The cost-to-go entry from the neighbor copies, the admissible set and the
                                       decayed routed-flit count, and the rank of each minimal axis
   ``dv/common/bn_csr_map_pkg.sv``     The register map, written from the Interface Specification, section
                                       Registers
   ``dv/model/murphi``                 The Murphi models of the ordering protocol and the power handshake (Protocol
                                       Models)
   ==================================  ============================================================================

Requirement items
-----------------

The plan refers to the acceptance items of the requirements by these labels.

========  ======================================================================================================
Label     Item
========  ======================================================================================================
A1        All 64 initiators run random AXI4 mixes with backpressure, errors and a full-network reset
          mid-traffic, and a shadow-memory scoreboard sees every transaction exactly once, in AXI ID order.
A2        Saturation of at least 0.30 flits/cycle/node under uniform traffic in balanced mode with cost
          selection, and the comparison against conventional mode with buffer-level selection per pattern.
A3        Zero-load latency of at most 3 cycles per horizontal hop, 6 per vertical hop and 4 at each NI.
A4        Router enables at 5 % load, gating after 2,000 idle cycles, wake penalty of at most 10 cycles, no flit
          lost.
A5        Traffic passes across swept and drifting tier phases, including exactly half a cycle.
R         Each reset alone, in mid-traffic, and an access in the first cycle after each reset ends.
I1        Every hop minimal and legal, admissible set never empty, no dead end, exhaustively for every node,
          input port and destination.
I2        Credits conserved, no flit lost, duplicated or interleaved within a VC.
I3        Cost tables converge to the legal hop count within 64 times the diameter in an idle network.
C1 to C4  The corner cases: wake in the commit cycle (C1), a 9-flit write behind saturated reads with a full
          reorder buffer (C2), cost saturation under hotspot load (C3), and a destination whose remaining column
          or row forbids the needed turn (C4).
========  ======================================================================================================

Design review findings (DR-, SR-, RR-, MR-) are listed with their covering
tests in the Design Review.

Running the tests
-----------------

Each testbench has its own folder with ``tb.f``, a top module ``tb_<name>``
and a test list with one run per line, the test name and its plusargs.
``make test`` runs every line of every ``tests.txt`` with Verilator and
assertions on, on fixed seeds, and ``make test-full`` adds every
``tests_full.txt``. A run ends with exactly one ``TEST PASSED <name>`` or
``TEST FAILED <name>: <reason>`` line, and a cycle watchdog fails a run that
hangs. Tests listed in ``dv/known_failing.txt`` are run and reported but do
not fail the target, and each of them is in the Known Issues.

=================================  =============================================================================
Target                             Passes when
=================================  =============================================================================
``make test``, ``make test-full``  Every line ends in ``TEST PASSED`` or is known failing
``make formal``                    Every proof of ``dv/formal/proofs.txt`` passes within its limit or is known
                                   failing (``make formal-full``: ``proofs_full.txt``)
``make mutants-ci``                Every row of ``dv/mutants/mutants.tsv`` is killed, proved equivalent or
                                   waived with a reason
``make coverage``                  Lines and branches of ``rtl/`` at 90 % or more, every cover point hit
``make saturation``                Every sweep runs and parses, and the 4x4x4 uniform sweep in balanced mode
                                   with cost selection saturates at 0.30 or more
``make enable-count``              Router flop-cycles under enable at 5 % load are 15 % or less
``make model``                     Every Murphi model ends without error and catches every fault variant
``make lint``                      Verilator and slang report nothing, and ``scripts/regs_check.sh`` finds the
                                   register header equal to ``bn_csr``
=================================  =============================================================================

The Result columns below give the outcome of the last ``.ci/run`` that the
README records (Measured results, CI run time) for the lines of
``tests.txt``, and of the runs named in the README for the other targets. A
line of ``tests_full.txt`` reads "not run" when it has not been run on the
present RTL.

A run whose plusargs end in ``+verilator+rand+reset+2 +verilator+seed+<n>``
starts from random initial state, so a reset value that is missing or wrong
shows up as a wrong result. Every other run starts with every flop at zero. The
``ni_pair`` testbench turns its assertions on only after the first rising
edge, because the NIs' AXI valid and ready registers hold their random value
until that edge clears them.
In the mesh runs the reset synchronizers and the sequencer also start
random, so these runs pass ``+assert_after_por=1``, which turns every
assertion off at time 0 and back on after 11 rising edges of every tier
clock (two synchronizer stages, the ``RST_LEAD`` cycles and one edge for the
reset values). Every tier is still in reset then, because the sequencer
holds the core reset for ``RST_LEAD`` cycles on its own. The first assertion
that fails stops the run and fails it.

Builds and CI
-------------

``make test`` builds ``JOBS`` testbenches at a time, largest first, and
starts each run as soon as its testbench is built. Builds run at ``nice``
10, below the runs, because a run's limit (600 s, ``TEST_TIMEOUT``) is in
wall time. A build that fails leaves no ``sim``, and each of its runs then
fails with ``testbench did not build``. The mesh testbenches verilate
``bn_tile`` once as a library with its bound checkers and link it into every
node, and the runner shares one library among the builds whose ``tile.f``
lists the same sources. The README (Using it) describes the job count, the
ccache, the tile libraries and the build lock.

``make ci`` runs ``test``, ``mutants-ci``, ``formal``, ``lint`` and ``elab``
side by side, with a third of the jobs each for the mutants and the proofs.
The mutant runner takes its baseline from the test step (``--no-baseline``).
``make ci`` does not run ``make coverage``, so run ``make coverage`` (or
``make test-coverage``) before a release and after a change to the RTL or a
test list.

CI run time
~~~~~~~~~~~

``.ci/run`` is timed on a clean clone with an empty ``HOME`` and ``CI=true``
under ``/usr/bin/time -v``, on eight cores and pinned to two
(``taskset -c 6,7``). The figures are in the README (Measured results, CI
run time rows). The longest chain is the lane of locked builds.

Coverage
--------

``make coverage`` builds every unit testbench and ``mesh_small`` with
``--coverage-line`` and ``--coverage-user`` (``COVERAGE=1``) in
``build/coverage``, adds the cover points of ``dv/coverage/cover.f``, runs
every line of their ``tests.txt``, merges the results with
``verilator_coverage --write`` and judges them with
``scripts/coverage_report.py``. Uncovered lines and branches are listed in
``build/coverage/report/uncovered.txt``.

A line counts as covered when a statement block that holds it has run, and
a branch is each arm of every if (an else not written included), every case
item and both arms of every ``?:``. Only ``rtl/`` is counted, and the bound
checkers are judged by their cover properties instead. A file with an always
block but no point fails the target, so that a unit cannot drop out unseen.
The 4x4x4 mesh is not built for coverage, because the route, cost and router
testbenches run its modules with 4x4x4 parameters.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with its reason,
for lines that no build can reach, and an exclusion that matches nothing
fails the target. So do a missing tool, a run that leaves no coverage file,
an unreadable line, a figure under 90 % and a cover point at 0. A miss that
cannot be closed yet is listed in ``dv/known_failing.txt`` as
``coverage/<what>`` and in the Known Issues, and is then reported without
failing the target. The figures are in the README (Measured results, Line
and branch coverage and Test plan cover points). The last run left lines
uncovered in helper functions of ``bn_cost`` whose results the cost tests
check, and one branch in ``bn_pwr``, the saturated idle count, which needs
2^24 - 1 idle cycles.

Unit testbenches
----------------

Route (dv/unit/route)
~~~~~~~~~~~~~~~~~~~~~

The testbench enumerates every node, input port and destination of the
4x4x4 mesh and compares ``bn_route`` with the routing model.

======  ======================  =================================================================  ======
Items   Test                    Checks                                                             Result
======  ======================  =================================================================  ======
I1      ``route_balanced``      Minimal, legal, non-empty, no dead end, the pick is the            Pass
                                lowest-numbered member, and the channel dependency graph of every
                                reachable route has no cycle
I1      ``route_conventional``  The same for conventional odd-even                                 Pass
I1      ``route_xyz``           The same for XYZ, where the set has one member                     Pass
I1, C4  ``route_corner``        Named cases where the remaining column or row forbids the turn     Pass
======  ======================  =================================================================  ======

Allocator (dv/unit/alloc)
~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ==================  =====================================================================  ======
Items  Test                Checks                                                                 Result
=====  ==================  =====================================================================  ======
I2     ``alloc_random``    Grants cycle by cycle against a model of the separable allocator,      Pass
                           class isolation, one grant per input and output
I2     ``alloc_fairness``  Round robin at both levels under full load                             Pass
I2     ``alloc_starve``    A request head that keeps failing VC allocation does not starve the    Pass
                           response half of the Local port
=====  ==================  =====================================================================  ======

Router (dv/unit/router)
~~~~~~~~~~~~~~~~~~~~~~~

======  =====================================  =======================================================  ======
Items   Test                                   Checks                                                   Result
======  =====================================  =======================================================  ======
A3      ``router_latency``                     Three cycles per hop for a lone head                     Pass
I2      ``router_stream``                      One flit a cycle per output, credits conserved, the      Pass
                                               horizontal credit loop of 5 cycles
I1, I2  ``router_xyz``,                        Random traffic in each mode and selection, at odd and    Pass
        ``router_balanced_buffer``,            even nodes. Every output is in the admissible set,
        ``router_balanced_buffer_odd``,        ordered packets take the pick, buffer selection takes
        ``router_conventional_buffer``,        the most credits, next-hop route fields match the
        ``router_conventional_buffer_even``    routing model, no flit lost or duplicated.
I1, I2  ``router_balanced_cost``               The testbench plays the six neighbors and sends tables   Pass
                                               in which one minimal axis is 40 cheaper toward most
                                               destinations, changed every 1,500 cycles. Each adaptive
                                               head takes the port that the rank rule gives for the
                                               copies in force at its arrival, ordered heads keep the
                                               pick, and once traffic stops the sent table equals the
                                               cost model's.
I2      ``router_saturated``                   Full offered load with downstream stalls, no loss, no    Pass
                                               interleaving within a VC
I2, R   ``router_reset_mid``                   Reset under traffic. Every credit counter restarts at    Pass
                                               zero and is refilled.
======  =====================================  =======================================================  ======

Cost unit (dv/unit/cost)
~~~~~~~~~~~~~~~~~~~~~~~~

The testbench plays the six neighbors of one ``bn_cost``, sends each
neighbor's table one entry a cycle per link, resends it whole on every
bring-up and keeps the last value the unit sent for every destination. The
cost model gives the expected entry from the copies sent, the admissible set
from Local and the routed-flit count through the decay rule. The
specification fixes settled values rather than cycle timing, so a table is
compared once the unit has been quiet for 300 cycles, and a test fails if it
does not settle within 20,000. After every reset the links are held down for
100 cycles, in which the unit must send nothing, and ``idle_o`` must be high
at their end.

=====  ===================================  ==========================================================  ======
Items  Test                                 Checks                                                      Result
=====  ===================================  ==========================================================  ======
I3     ``cost_recompute``,                  Bursts of random neighbor entries, then every entry         Pass
       ``cost_recompute_odd``,              against the model, in each mode
       ``cost_recompute_conventional``,
       ``cost_recompute_xyz``
C3     ``cost_saturate``                    Neighbor values of 240 to 254 with the count at 112 and at  Pass
                                            zero. Entries saturate at 254 and 255 is never sent.
I3     ``cost_edge_low``,                   Corner routers with three links, edge copies never chosen   Pass
       ``cost_edge_high``
I3     ``cost_decay``                       Steady routed counts for several shifts and clamps (clamp   Pass
                                            0 and shift 0 included) against the decay rule, decay to
                                            zero, random pulses
I3     ``cost_hyst_1``, ``cost_hyst_4``,    While the unit is busy, no sent entry moves by less than    Pass
       ``cost_hyst_16``                     the threshold, and one moved by exactly the threshold is
                                            sent. Held entries are flushed once updates stop, and the
                                            table is exact.
I3, R  ``cost_resend``                      Each link goes down and up. The whole table is resent, and  Pass
                                            the copy of a neighbor that changed while its link was
                                            down is refreshed.
I3     ``cost_rank``, ``cost_rank_edge``    ``rank_o`` for eight random lookups a cycle against the     Pass
                                            model, with many ties and random sleeping neighbors
R      ``cost_reset_mid``                   Reset during neighbor updates and routed pulses. Nothing    Pass
                                            is sent in reset, the first rank after reset follows the
                                            hop-count copies, and bring-up resends the whole table.
I3     ``cost_idle``                        After bring-up the unit sends nothing for 3,000 cycles and  Pass
                                            ``idle_o`` stays high
R      ``cost_random_init``,                Random initial state, then random neighbor bursts. Node 0   Pass
       ``cost_random_init_edge``            is the router whose all-zero start would hide a wrong
                                            reset value in the recompute pipeline.
=====  ===================================  ==========================================================  ======

Vertical link (dv/unit/vlink)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench joins two ``bn_vlink`` ends through a bond model, each on its
own tier clock, with router models on both sides and a credit model of the
link.

======  =============================  =========================================================  =============
Items   Test                           Checks                                                     Result
======  =============================  =========================================================  =============
A5, I2  ``phase_0``,                   Flits and cost entries cross in order at fixed phases, a   Pass
        ``phase_quarter``,             hop of at most 5 cycles (the design target), no FIFO
        ``phase_half``,                overflow
        ``phase_three_quarters``,
        ``phase_lead``, ``phase_lag``
I2      ``load_full``, ``drain_slow``  Full load with and without a slow receiver, credits        Pass
                                       conserved
A5      ``drift_forward``,             Slow phase drift in both directions                        Pass
        ``drift_back``
A5      ``loop_0``, ``loop_quarter``,  Credit loop of at most 8 cycles at every fixed phase, and  Pass
        ``loop_half``,                 one VC streaming at full rate
        ``loop_three_quarters``,
        ``loop_lead``, ``loop_lag``
A5      ``loop_drift``                 The same while a drift of 1 ps every 4 cycles crosses      Known failing
                                       exact alignment
A5      ``loop_drift_slow``            The same with a drift of 1 ps every 40 cycles              Pass
R       ``random_init``,               Random initial state, without and with link resets         Pass
        ``reset_random_init``
R, I2   ``reset_low``,                 Link down and bring-up under load. Poisoned tails close    Pass
        ``reset_high``,                open packets, the router keeps its credits while the bond
        ``reset_both``,                counts restart, and bring-up never waits for empty VCs.
        ``reset_aligned_low``,
        ``reset_aligned_high``,
        ``reset_aligned_both``,
        ``reset_half``,
        ``reset_drift``
R, I2   ``skew_traffic``,              Alive, pointer and data bits arriving a cycle apart. The   Pass
        ``reset_skew_low``,            staged reset keeps a stale entry out of the running side.
        ``reset_skew_high``,
        ``reset_skew_drift``
R       ``reset_slow_advert``,         A router input slow to advertise its slots after reset,    Pass
        ``reset_slow_advert_light``    under heavy and light load
R, I2   ``reset_full_input``,          Link resets while the receiving router input is full or    Pass
        ``reset_saturated``            drains slowly
R, I2   ``reset_forward_poison``       Link resets among packets that already end in a poisoned   Pass
                                       tail from an earlier hop. The run fails unless such a
                                       tail arrives.
R       ``reset_long_hold``,           One end held in reset for 92 cycles, and a second reset    Pass
        ``reset_twice``                20 cycles after the first. The link must come up (RR-02).
R, I2   ``reset_down_head``            Heads sent while the link is down. The rest of each such   Pass
                                       packet is dropped up to its tail (RR-03). The run fails
                                       unless such a head is sent.
======  =============================  =========================================================  =============

Initiator NI (dv/unit/ni_init)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ====================================  =========================================================  ======
Items   Test                                  Checks                                                     Result
======  ====================================  =========================================================  ======
A3      ``ni_init_latency``                   Four cycles or fewer each way                              Pass
A1      ``ni_init_basic``,                    Random mixes, per-ID order, packet formats, first-hop      Pass
        ``ni_init_backpressure``              route fields
A1      ``ni_init_errors``                    DECERR and over-long SLVERR in ID order, W beats consumed  Pass
A1      ``ni_init_poison``                    Poisoned read responses and slice errors per beat          Pass
A1, C2  ``ni_init_full``,                     32 reads and 32 writes outstanding, AR and AW stalled      Pass
        ``ni_init_full_stall``                while full
R       ``ni_init_recover``,                  Recovery pulses, resets and their mix: the epoch           Pass
        ``ni_init_reset``, ``ni_init_mix``    advances, stale responses are discarded, aborted
                                              transactions are answered only after recovery
R       ``ni_init_hold``                      Injection hold at packet boundaries                        Pass
A1      ``ni_init_small_mesh``                Nodes outside a smaller mesh are unmapped                  Pass
A1      ``ni_init_same_target``               Two IDs to two targets with delayed responses, per-ID      Pass
                                              order
R       ``ni_init_por``                       ``por_n`` among resets and recovery pulses. The epoch      Pass
                                              restarts from its power-on value.
A1      ``ni_init_same_id_alloc_release``     The only slot of an ID released in the cycle the same ID   Pass
                                              allocates (``NO_BYPASS``, CP-NI-02, fails if never hit)
A1      ``ni_init_release_pick``              Releases of one ID in consecutive cycles and across a      Pass
                                              ready stall (``NO_PICK_STALL``, CP-NI-03, fails if never
                                              hit)
I1      ``ni_init_mode_change``               Queued requests are routed again after a mode change,      Pass
                                              with injection held until the sweep ends (MR-01)
======  ====================================  =========================================================  ======

Target NI (dv/unit/ni_tgt)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ==============================  ===============================================================  ======
Items  Test                            Checks                                                           Result
=====  ==============================  ===============================================================  ======
A1     ``ni_tgt_smoke``,               Slice accesses and response packets against the request packets  Pass
       ``ni_tgt_random_1``,
       ``ni_tgt_random_2``,
       ``ni_tgt_random_3``
A3     ``ni_tgt_latency``              Four cycles or fewer each way                                    Pass
A1     ``ni_tgt_aw_after_w_1``,        A slice that holds AWREADY until WVALID                          Pass
       ``ni_tgt_aw_after_w_2``
A1     ``ni_tgt_errors``               Slice SLVERR and DECERR passed through per beat and on B         Pass
A1, R  ``ni_tgt_poison``               Writes closed by a poisoned tail finish with zero-strobe beats   Pass
                                       and return the slice's BRESP
A1     ``ni_tgt_backpressure``,        Stalls on every channel, and one beat a cycle sustained          Pass
       ``ni_tgt_full_rate``
I1     ``ni_tgt_mode_balanced``,       Response first-hop route fields in each mode                     Pass
       ``ni_tgt_mode_conv``,
       ``ni_tgt_mode_xyz``
R      ``ni_tgt_reset``,               Reset under traffic and soon after start, with the slice reset   Pass
       ``ni_tgt_reset_early``          too (``KEEP_SLICE``)
=====  ==============================  ===============================================================  ======

NI pair (dv/unit/ni_pair)
~~~~~~~~~~~~~~~~~~~~~~~~~

Both NIs back to back through router models, with a shadow memory.

=====  =============================  ================================================================  ======
Items  Test                           Checks                                                            Result
=====  =============================  ================================================================  ======
A1     ``ni_pair_smoke``,             End-to-end data and order in each mode                            Pass
       ``ni_pair_random_1``,
       ``ni_pair_random_2``,
       ``ni_pair_random_3``
A1     ``ni_pair_errors``             Unmapped, over-long and slice errors                              Pass
A1     ``ni_pair_aw_after_w``,        Slice and link backpressure                                       Pass
       ``ni_pair_backpressure``
A1     ``ni_pair_hot_lines``          Many accesses to few lines, narrow transfers                      Pass
A1     ``ni_pair_full_rate``          Full outstanding counts at one request a cycle                    Pass
R      ``ni_pair_reset``,             Reset in mid-traffic and soon after start, from random initial    Pass
       ``ni_pair_reset_early``        state
=====  =============================  ================================================================  ======

Storage wrappers (dv/unit/lib)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lib_macros`` checks the RAM wrappers in their flop and macro shapes
against a reference array. Result: pass.

Registers (dv/unit/regs)
~~~~~~~~~~~~~~~~~~~~~~~~

The testbench runs ``bn_csr`` at 4x4 (tier 1) and at 2x2 (tier 3) at its
ports, against ``bn_csr_map_pkg``.

=========  =================  ==================================================================  ======
Items      Test               Checks                                                              Result
=========  =================  ==================================================================  ======
Registers  ``regs_header``    Compiles ``include/bn_noc_regs.h`` with gcc as C99 with warnings    Pass
                              as errors and compares every offset, field, mask and reset value
                              with ``bn_csr_map_pkg``
R          ``regs_access``    Every one of the 1,024 words read against the map (the 2x2 block    Pass
                              answers PSLVERR for routers 4 to 15), ones and a pattern in every
                              writable register, refused writes to undefined and read-only
                              offsets, misaligned and partial-strobe transfers, ``ROUTE`` = 3, a
                              ``MODE`` write without ``ALL_HELD_IDLE``, transfers in reset, a
                              write in the first cycle after ``rst_n`` and a read in the first
                              cycle after ``por_n``
R          ``regs_counters``  ``STATUS`` for all 32 input combinations, ``PWR_STATE``, and every  Pass
                              event counter against the testbench's count over four rounds of
                              random events, clears and a tier reset
R          ``regs_mode``      The mode merge at the ports: the reset value taken on leaving       Pass
                              recovery, adoption of an offered route with ``SEL`` kept, a
                              written mode, and no change by a later offer, then the
                              configuration outputs
=========  =================  ==================================================================  ======

``make lint`` also runs ``scripts/regs_check.sh``, which reads the header
and ``rtl/csr/bn_csr.sv`` and compares every offset, field mask and shift,
reset value, enumerated value and per-router macro of the header with the
block's localparams, read-data packing and write slices. It fails on any
mismatch, on a header line that it cannot parse, and on a value that only
one side holds.

Recovery controller (dv/unit/recover)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench joins four ``bn_recover`` instances through their bond status
and drives each tier's quiet input. Every tier must enter recovery after a
reset event, no tier may leave while any tier is busy, and every tier must
leave in the end.

=====  ===================================  ==========================================================  ======
Items  Test                                 Checks                                                      Result
=====  ===================================  ==========================================================  ======
R      ``recover_stack``                    A staggered power-up, a tier reset while another tier       Pass
                                            drains, back-to-back resets and a full-network reset
                                            (CP-RS-04)
R      ``recover_exit_race``,               A tier leaves recovery and another is reset a few cycles    Pass
       ``recover_exit_race_held_late``,     later, with the held and reset reports late by 13 cycles
       ``recover_exit_race_reset_late``     (RR-01)
R      ``recover_lone_reset``,              A lone tier reset, with the held report late (RR-01)        Pass
       ``recover_lone_reset_held_late``
R      ``recover_mode_merge``,              One, two and three adjacent tiers reset by ``por_n``, a     Pass
       ``recover_mode_merge_busy_late``     reset in the middle of a mode change, the whole stack, and
                                            a middle tier that reaches its quiet count first (RR-04,
                                            RR-05, MR-03)
R      ``recover_por_pulse``                ``por_n`` pulses of 1 to 4 cycles on both end tiers         Pass
                                            through ``bn_rst_seq`` (MR-02)
R      ``recover_poweron``,                 The stack powered up 63 ways (bottom, top or middle first,  Pass
       ``recover_poweron_seq``              0 to 12 cycles apart, tiles busy for 0, 12 or 24 cycles
                                            after release), directly and through ``bn_rst_seq``. Every
                                            tier leaves recovery once and never enters it again, and
                                            the stack agrees on the mode.
=====  ===================================  ==========================================================  ======

Tile rate (dv/unit/tile_rate)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_rate.sv`` times packets and counts flits at the ports of eight
``bn_tile`` instances, with no view inside a tile: a row of four on one clock
(4x1x1) and a column of four through the bond (1x1x4), tier k running k times
the bond phase behind tier 0. Settings are at their reset values. A shadow
memory checks every beat, and a monitor on every output and bond checks
packet framing, VC use, silent edge ports, and the depth each input lends
before the first flit (5 per VC horizontal, 8 vertical). A hop is timed from
a head at one tile's output to the same head at the next tile's output,
rounded up to cycles of the later clock (Interface Specification, section
Latency). A path's limit adds 4 cycles per NI, 3 per horizontal hop and 6 per
vertical hop, with the last router's pass into the NI counted as a horizontal
hop and one more cycle for a read response.

======  ===================================  =========================================================  ======
Items   Test                                 Checks                                                     Result
======  ===================================  =========================================================  ======
A3, A5  ``hop_phase_0``,                     One packet in flight with routers clock-gated between      Pass
        ``hop_phase_quarter``,               packets: a write and a read of 1 and of 8 beats each way
        ``hop_phase_half``,                  over 3, 1 and 0 hops in the row and the column, at bond
        ``hop_phase_three_quarters``,        phases of 0, 625, 1,250, 1,875, 1 and 2,499 ps. Every
        ``hop_phase_lead``,                  horizontal hop 3 cycles or fewer, every vertical hop 6 or
        ``hop_phase_lag``                    fewer, every path within its limit.
A3, A5  ``hop_ungated_half``                 As ``hop_phase_half`` with clock gating off                Pass
                                             (``GATE_THRESHOLD`` 0)
A5, I2  ``stream_phase_0``,                  120 writes of 8 beats along the row and the column at      Pass
        ``stream_phase_quarter``,            once, both ways. REQ0 must carry a flit in every cycle of
        ``stream_phase_half``,               a 600-cycle window on every link of the path, and every
        ``stream_phase_three_quarters``,     line reads back as written.
        ``stream_phase_lead``,
        ``stream_phase_lag``
======  ===================================  =========================================================  ======

The vertical hop and stream figures per phase are in the README (Measured
results, Vertical hop and Vertical credit loop).

Top-level testbenches
---------------------

Mesh (dv/top/mesh and dv/top/mesh_small)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh testbench gives every node an AXI traffic generator
(``bn_axi_init``), a slice with random latency and backpressure
(``bn_axi_slice``), a power controller model (``bn_pctl_model``) and two
port checkers (``bn_axi_if_chk``), in one harness
(``dv/common/bn_node_harness.sv``), with a bond model that sets each tier's
phase (``bn_bond_model``). ``mesh`` builds it at 4x4x4 and ``mesh_small`` at
2x2x4. The scenarios are in ``dv/top/mesh/tb_mesh_scn_*.svh``, and the
register tasks in ``tb_mesh_apb.svh`` (``apb_write``, ``apb_write_strb``,
``apb_read``, ``apb_write_ok``, ``apb_read_ok``, ``wait_all_held_idle`` and
``set_mode_all(route, sel)``).

The shadow-memory scoreboard accepts every outcome the Interface
Specification allows and sees every transaction exactly once, in AXI ID
order. Every read is answered from one slice read of its shape that ended
after it was issued. A read exposed to a reset event (open as a pin falls,
or taken by another tier before the event reached every tier) may have been
aborted, so it is matched only up to its last beat that is not SLVERR. Only
an exposed request may be answered SLVERR for an abort. The scoreboard also
judges every write that a reset found unperformed, taking the first rising
``held_busy`` on the bond after the pins rise as the end of recovery.

============================================  ==================================================================
Answer                                        Fault when the write is performed at its slice
============================================  ==================================================================
None, because its own tier was reset          After recovery ended, or after a write issued once the reset ended
                                              (Recovery, step 4)
SLVERR that the slice did not give (aborted)  After recovery ended, after a write issued once the reset ended,
                                              or after its response (Recovery, step 4 and the rule below the
                                              steps)
The slice's OKAY                              While every tier was in recovery (Recovery, steps 2 and 3), or
                                              after a newer write of the same ID from the same initiator that
                                              the slice also answered (Ordering)
The slice's own error                         After a newer write of the same ID, as above
============================================  ==================================================================

A write answered by its slice and performed after recovery was held in its
NI, and is printed with the rules that allow it. The check is on in every
mesh run (``+check_late_writes=0`` turns it off), and every run fails if an
initiator has more than 32 reads or writes open. A test name below is
followed by the meshes it runs on, and "full" marks a line of
``tests_full.txt``.

======  ======================================  ================================================  =============
Items   Test                                    Checks                                            Result
======  ======================================  ================================================  =============
A1      ``random_fill`` (both)                  Random mixes with slice errors, DECERR,           Pass
                                                over-long bursts and backpressure. Responses are
                                                held until every initiator has all 32 read and
                                                32 write slots in use.
A1      ``random_s1``, ``random_s2_errors``,    Random mixes, then with slice errors and slices   Pass
        ``random_s3_busy`` (2x2x4)              that hold AWREADY until WVALID, then 16 IDs at
                                                full outstanding counts, no gaps, half the ready
                                                cycles stalled
A1      ``random_busy`` (4x4x4, full)           As ``random_s3_busy``, with AWREADY held until    Not run
                                                WVALID
A1, R   ``random_soak``,                        Quotas of 200 to 400 transactions per initiator,  Not run
        ``random_soak_errors``,                 with errors and a full-network reset
        ``full_reset_soak`` (4x4x4, full)
A1, R   ``full_reset`` (both)                   Full-network reset in mid-traffic with errors,    Pass
                                                then traffic from the first cycle after reset
A1, R   ``tier_reset_0``, ``tier_reset_1``,     Each tier's ``rst_n`` alone and one tier's        Pass
        ``tier_reset_2``, ``tier_reset_3``      ``por_n`` in mid-traffic with slice errors, then
        (both), ``tier_por_2`` (2x2x4)          traffic from the first cycle after reset
R       ``poweron_first_access`` (both),        Traffic from the first cycle after power-on,      Pass
        ``poweron_first_access_all`` (4x4x4)    with every initiator presenting a request in
                                                that cycle in the ``_all`` run
R       ``reset_first_rst_1``,                  A reset in mid-traffic. No AXI transfer           Pass
        ``reset_first_por_2``,                  completes and no valid leaves a closed port, an
        ``reset_first_rst_all`` (2x2x4),        APB read in the link-reset lead answers PSLVERR
        ``reset_first_por_all`` (both)          with 0, and in the first open cycle an AXI
                                                request and an APB write are taken.
R       ``reset_write_order`` (2x2x4)           A write held across the reset of a tier on its    Pass
                                                path is answered SLVERR, and a later write to
                                                the address wins (``EARLY_SLVERR``)
R       ``reset_stale_read_src``,               An old slice answer never reaches a newer read,   Pass
        ``reset_stale_read_dst`` (2x2x4)        for a reset of the source and of the target tier
                                                (``KEEP_SLICE``)
R       ``reset_heavy_reads`` (2x2x4)           Reads between tiers 0 and 2 while tier 1 resets   Pass
R       ``local_recovery``,                     A write held while its own tier resets, then new  Pass, 4x4x4
        ``local_recovery_por`` (both, full at   writes to the address from the reset initiator    not run
        4x4x4)                                  and another tier. A later read never returns the
                                                old write (``LOCAL_RECOVERY``).
R       ``reset_skew_poweron_por_rst``,         Reset pins released at offsets swept a cycle at   Pass
        ``reset_skew_poweron_tier``,            a time: ``rst_n`` against ``por_n`` (-4 to 4 and
        ``reset_skew_por_tier_busy`` (both),    12 to 24 cycles), tier against tier, one tier
        ``reset_skew_poweron_single``,          against the rest, 1 ps either side of an edge,
        ``reset_skew_poweron_edge_after``,      offset phases, pulses of 2 to 22 cycles, one and
        ``reset_skew_poweron_edge_before``,     every tier in mid-traffic. Every initiator of a
        ``reset_skew_poweron_phase``,           reset tier requests from its first cycle, and
        ``reset_skew_rst_all_busy``,            every request taken in a first open cycle must
        ``reset_skew_por_all_busy``,            be answered OKAY (Interface Specification,
        ``reset_skew_poweron_por_late``,        section Reset inputs).
        ``reset_skew_pulse_por_all``,
        ``reset_skew_pulse_rst_busy`` (2x2x4)
R       ``reset_alone_rst_0``,                  One reset pin of one tier alone in mid-traffic,   Pass
        ``reset_alone_rst_2``,                  with the checks of ``reset_skew``. With
        ``reset_alone_rst_3``,                  ``reset_skew_pulse_rst_busy`` and
        ``reset_alone_por_0``,                  ``reset_skew_por_tier_busy`` every pin of every
        ``reset_alone_por_1``,                  tier is covered.
        ``reset_alone_por_3`` (2x2x4)
R       ``rinit_random_errors`` (both, full at  From random initial state: traffic with errors,   Pass, 4x4x4
        4x4x4), ``rinit_phase``,                tiers at fixed and drifting phases, an access in  not run
        ``rinit_poweron_first`` (2x2x4)         the first cycle after power-on
A5      ``phase_half``, ``phase_sweep``,        Traffic at half a cycle, at swept phases and      Pass
        ``phase_drift`` (2x2x4)                 drifting
A5      ``phase_drift_cover`` (2x2x4)           Drift until every bond has passed all 20 offset   Pass
                                                bins of a period under traffic, and tier 1
                                                exactly half a cycle from tier 0
C4, I1  ``turn_corner`` (both)                  Fixed-path writes, then adaptive reads, between   Pass
                                                pairs whose plane rules (1 and 2, 4 and 5, 3)
                                                forbid a later turn. The routing model confirms
                                                that each pair has a turn leading to a dead end.
C2      ``write_behind_reads`` (both, full at   A 9-flit write from node 0 while its 32 read      Pass, 4x4x4
        4x4x4)                                  slots are full with data held and the row is      not run
                                                saturated with reads. The write completes, then
                                                the reads drain in ID order (CP-C2).
C2      ``write_behind_mesh`` (both, full at    Two same-ID 9-flit writes to the far corner,      Pass
        4x4x4)                                  turning in x, y and z, against reads from every
                                                other node with node 0's read slots full. Both
                                                complete in order.
I3, C3  ``cost_convergence`` (both)             After a hotspot burst, every table reaches the    Pass
                                                legal hop count (a breadth-first search, checked
                                                against the model) within 64 times the diameter
C3, I3  ``cost_saturation`` (both)              Clamp 255 and shift 15, then a hotspot burst.     Pass
                                                Entries reach 254 and never 255, then return to
                                                the hop counts within 64 times the diameter.
======  ======================================  ================================================  =============

Other mesh runs are in the sections Latency method, Sustained load,
Registers and run-time modes, and Power management. The figures of the
latency, cost convergence and cost saturation runs are in the README
(Measured results).

Latency method
~~~~~~~~~~~~~~

``latency_modes`` sends one read and one write at a time from node 0 to each
node along x, then y, then z, and then to the far corner, with zero-latency
slices and no ready stalls, in each of the five routing and selection modes.
It sets each mode with ``set_mode_all`` and reads ``MODE`` back from every
tier first. Each one-way path is timed from the handshake at one port to the
first valid cycle at the other, in cycles of the receiving clock rounded up.
The figure per hop is the rise over every hop of one axis divided by the
number of hops, rounded up, and the longest single hop is the rise from the
node one hop back, so a slow hop cannot hide in the average. The figure per
NI is half of the distance-0 figure less one hop in x. The far corner is
judged against the sum of the bounds, with the ejection taken as one
horizontal hop (35 cycles at 2x2x4, 47 at 4x4x4). Each figure is the largest
over the read request, read response, write request and write response.

======  ==================================  ==========================================================  ======
Items   Test                                Checks                                                      Result
======  ==================================  ==========================================================  ======
A3      mesh ``latency_modes``, mesh_small  Three hops in x, y and z at 4x4x4, one in x and y at        Pass
        ``latency_modes``                   2x2x4, and the far corner, in every mode, at phase 0
A3, A5  mesh_small ``latency_modes_half``,  The same with every bond at half a cycle, at 625, 1,875     Pass
        ``latency_modes_sweep``,            and 2,187 ps, and with three tier clocks drifting
        ``latency_modes_drift``, mesh
        ``latency_modes_half`` (full)
A3      mesh_small ``latency``              Single hops with zero-latency slices                        Pass
======  ==================================  ==========================================================  ======

The measured figures are in the README (Measured results, Horizontal hop,
Vertical hop and NI latency).

Sustained load and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``saturation`` scenario measures throughput (item A2). In open-loop
mode each initiator model creates a transaction with probability L / 7 in
every cycle, on its own seed, where L is the offered load in flits per cycle
per node. Creation never waits for the network, so latency includes the time
queued at the source. One transaction in four is a write, each an INCR burst
of 2, 4, 6 or 8 beats (2 + beats flits) with one of 16 IDs.

.. table:: Destination patterns

   =========  =====================================================================================================
   Pattern    Destination of each transaction
   =========  =====================================================================================================
   uniform    Any of the other nodes, equally likely
   transpose  Node (x, y, z) sends to (3 - x, 3 - y, 3 - z), the transpose of "Plane-Balanced and Deadlock-Free
              Adaptive Routing for 3D Networks-on-Chip", section 4, with coordinates from 0. At 2x2x4 it is (1 - x,
              1 - y, 3 - z).
   hotspot    With probability 20 % one of the four central tiles of the top tier, otherwise any other node. At
              2x2x4 the hotspot is the whole top tier.
   =========  =====================================================================================================

Zero-load latency is the mean of 64 single transactions. Each load step
runs 500 cycles of warm-up and a 1,000-cycle window, measures the
transactions created in the window (for at most 4,000 cycles, an open one at
its age then), and lets the network empty. The sweep stops at the first step
whose mean latency reaches three times zero-load and interpolates the
saturation load from the step before. The slices answer in 1 to 8 cycles
with no ready stall, and the scoreboard and every assertion stay on.
``+sat_modes`` picks the modes (``all`` for the five, ``both`` for balanced
with cost selection and conventional with buffer-level selection), and
``set_mode_all`` changes mode between sweeps. A monitor in every router
(``bn_sat_mon``, through DPI-C) prints the share of heads with a choice,
stale ranks and their lag, the routed-flit count against ``COST_CLAMP``, the
costs sent and the link use per plane and axis.

A run fails when a check fails, when the first step does not carry its load
within 20 %, when the network does not empty, when an adaptive sweep sees no
adaptive head, or, at 4x4x4, when uniform traffic in balanced mode with cost
selection saturates below 0.30. A pattern on which balanced mode saturates
below conventional mode prints a ``sat LOSS`` line, which is listed in the
Known Issues and does not fail the run.

.. table:: ``make saturation`` variables

   ===============  ===============================================================================================
   Variable         Effect
   ===============  ===============================================================================================
   ``TESTS``        Picks testbenches or lines (``mesh``, ``mesh_small``, ``mesh/sat_hotspot_seed93``)
   ``SAT_SPLIT=1``  Runs each mode of a line in a process of its own, ``JOBS`` at a time. A split run gives the
                    figures of the binary started by hand with the same arguments.
   ``SAT_MODES``    Sweeps only the modes given (``balanced/cost,conventional/buffer``)
   ``SAT_BUILD=0``  Uses the testbench already built in ``BUILD_DIR``
   ===============  ===============================================================================================

=====  ================================  =======================================================  =============
Items  Test                              Checks                                                   Result
=====  ================================  =======================================================  =============
A2     mesh ``sat_uniform_target``       Balanced mode with cost selection at 0.20 and 0.30       Pass
                                         under uniform traffic, fails at or below 0.30
A2     mesh_small ``sat_smoke``,         A two-step uniform sweep in both modes, and one step of  Pass
       ``sat_smoke_patterns``            each pattern in balanced mode (the generator and the
                                         sweep only)
A2     mesh ``sat_uniform``,             All five modes per pattern, two seeds, at 4x4x4          Target met,
       ``sat_transpose``,                                                                         loss on every
       ``sat_hotspot``,                                                                           pattern
       ``sat_uniform_seed91``,                                                                    (README)
       ``sat_transpose_seed92``,
       ``sat_hotspot_seed93``
       (``make saturation``)
A2     mesh_small ``sat_uniform``,       The same at 2x2x4 with a 3,000-cycle window and 128      README
       ``sat_transpose``,                zero-load samples
       ``sat_hotspot``
       (``make saturation``)
=====  ================================  =======================================================  =============

The saturation figures and the comparison of routing and selection modes are
in the README (Measured results, Saturation and Routing against selection
rows), and the loss against conventional mode in the Known Issues.

Registers and run-time modes (dv/top/mesh_small)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register runs drive each tier's APB port through ``bn_apb_driver``, and
``bn_apb_chk`` checks the handshake on every tier in every mesh run: setup
before access, control stable through the transfer, no wait state, PSLVERR
with 0 for every read that fails and for every transfer while the tier's
reset pin has been low for four cycles, and ``prdata`` and ``pslverr`` at 0
outside an access. Expected values come from ``bn_csr_map_pkg``. Expected
counts come from the testbench, which adds one DECERR to its tier for every
unmapped request and the request and response flits of every mapped one to
every router of both minimal paths. Every minimal path visits the same number
of routers, so the sum of ``ROUTED_FLITS`` over the network is exact in every
mode, and each router's own count is exact in XYZ mode.

======  =========================================  ====================================================  ======
Items   Test                                       Checks                                                Result
======  =========================================  ====================================================  ======
R       ``csr_access``                             Reset values, undefined, misaligned and               Pass
                                                   partial-strobe transfers, read-only writes, every
                                                   writable field with four patterns, ``HOLD``,
                                                   ``STATUS``, every ``MODE`` value, ``ROUTE`` = 3,
                                                   ``MODE`` writes with some tiers held, counters and
                                                   clears, then ``rst_n`` and ``por_n`` of one and of
                                                   every tier with transfers in reset
A1      ``csr_counters_balanced_cost``,            Random traffic in each mode. ``ROUTED_FLITS``,        Pass
        ``csr_counters_balanced_buffer``,          ``DECERR_COUNT``, ``POISON_COUNT`` and
        ``csr_counters_conventional_cost``,        ``STALE_COUNT`` at 0, ``SLEEP_CYCLES`` within the
        ``csr_counters_conventional_buffer``,      cycles since its clear
        ``csr_counters_xyz_cost``,
        ``csr_counters_xyz_buffer``
R       ``csr_mode_change``                        A ``MODE`` write without the hold is refused, then    Pass
                                                   six mode changes under traffic, one per ordered pair
                                                   of routing modes
R       ``csr_mode_merge_por_1``,                  A lone ``por_n`` or ``rst_n`` while the others run    Pass
        ``csr_mode_merge_por_3``,                  another mode. The reset tier takes the running
        ``csr_mode_merge_rst_2``                   route, and cost selection after ``por_n``.
R       ``csr_mode_reset_mid``                     ``rst_n`` of a tier in the middle of a mode change.   Pass
                                                   ``MODE`` is kept, ``STATUS.MODE_HOLD`` is set, and
                                                   repeating the procedure completes it.
R       ``csr_stale_src``, ``csr_stale_mid``       A read response held across ``rst_n`` of the source   Pass
                                                   tier or a tier on the path adds exactly 1 to
                                                   ``STALE_COUNT``
A4, I1  ``mode_write_off``                         ``MODE`` written to XYZ and back with every router    Pass
                                                   Off. One read wakes exactly the routers of its path
                                                   in the new mode.
======  =========================================  ====================================================  ======

Counter wrap at 2^32 is not reached, and ``POISON_COUNT`` is checked to be 0
only in runs without a reset, because the testbench cannot see which packets
a link cut.

Other top-level testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ==================================  =========================================================  =======
Items  Testbench and test                  Checks                                                     Result
=====  ==================================  =========================================================  =======
A1     noc ``noc_smoke`` (full)            A short random mix through ``bn_noc``                      Not run
A1     noc_elab ``noc_elab_2x2x2``,        The network with its flat ports at 2x2x2, 2x2x4 and        Pass
       noc_elab_z4 ``noc_elab_2x2x4``,     4x4x4, with directed writes and reads between nodes
       noc_elab_full ``noc_elab_4x4x4``
R      noc_elab                            Requests presented in the first cycle after power-on and   Pass
       ``first_cycle_2x2x2_phase0``,       after each tier's ``rst_n``, at several tier phases
       ``first_cycle_2x2x2_phase3``;
       noc_elab_z4
       ``first_cycle_2x2x4_phase0``,
       ``first_cycle_2x2x4_phase2``,
       ``first_cycle_2x2x4_half``;
       noc_elab_full
       ``first_cycle_4x4x4_phase0``,
       ``first_cycle_4x4x4_phase2``,
       ``first_cycle_4x4x4_half``
R      axi_chk ``reset_idle``              Self-test of the AXI port checker: readies in the first    Pass
                                           cycle after reset pass, and a ready held high in reset is
                                           flagged
=====  ==================================  =========================================================  =======

Bound checkers
--------------

Every checker is a module under ``rtl/chk``, bound by ``rtl/chk/bn_binds.sv``
or ``rtl/chk/bn_flow_binds.sv`` and listed in ``rtl/bn_chk.f``, so it runs in
every unit, tile and mesh build that contains its unit.


=====================  ===============  =======================================================================
Checker                Bound to         Checks
=====================  ===============  =======================================================================
``bn_inport_chk``      ``bn_inport``    Slot accounting, pointers, framing in the array, the credit of a read
                                        (``a_slot_total``, ``a_read_credit``, ``a_read_head_first``)
``bn_credit_chk``      ``bn_inport``    Input credit conservation with the real sender (``a_credit_conserved``)
``bn_alloc_chk``       ``bn_alloc``     One-hot grants, class isolation, credits, the response VC and switch
                                        wait bounds (``a_rsp_wait_bound``, ``a_sa_wait_bound``,
                                        ``a_sa_held_bids``)
``bn_xbar_out_chk``    ``bn_xbar_out``  VC ownership, whole packets on each link, the S2 read against the S1
                                        grant (``a_busy_owned``, ``a_owner_single``, ``a_tail_matches``)
``bn_credit_out_chk``  ``bn_xbar_out``  The output credit count against the link (``a_credit_count``)
``bn_class_chk``       ``bn_router``    Class isolation, writes on REQ0 and reads on REQ1
``bn_flow_chk``        ``bn_router``    Credit spend and bound, framing, no duplication or loss per class,
                                        response progress, and the link-down and power-off rules below
``bn_cost_chk``        ``bn_cost``      Saturation at 254, the clamp, one pick and one send a cycle, a quiet
                                        unit when idle
``bn_vlink_chk``       ``bn_vlink``     Gray pointers and counts, FIFO bound and claims, lending rules,
                                        poisoned tails, the hold rules across the bond
``bn_vlink_fill_chk``  ``bn_vlink_tx``  FIFO occupancy of at most 6 entries as the sender sees it
                                        (``a_fill_max``)
``bn_link_chk``        ``bn_tile``      Link protocol on every link port and both NIs: credits, framing, poison
``bn_hold_chk``        ``bn_tile``      The ``sleep`` and ``hold`` rules on every link port and both NIs
``bn_tile_chk``        ``bn_tile``      Ports closed in reset, known idle status
``bn_pwr_chk``         ``bn_pwr``       Step order, an arrival clocks its own capture (``a_arrival_clocked``),
                                        a wake yields the commit (``a_commit_yields``), no credit reaches an
                                        unpowered router (``a_no_arrival_unpowered``)
``bn_ni_init_chk``     ``bn_ni_init``   AXI and packet rules, slot use, the first hop in the current mode
                                        (``a_first_hop``), no valid or ready in reset
``bn_ni_tgt_chk``      ``bn_ni_tgt``    AXI and packet rules toward the slice and the network
``bn_csr_chk``         ``bn_csr``       Access rules, sticky registers, a mode change only while quiet
                                        (``a_mode_write_quiet``, ``a_mode_change``)
``bn_recover_chk``     ``bn_recover``   Recovery entry and exit (``a_leave_no_reset``)
``bn_rst_seq_chk``     ``bn_rst_seq``   The reset lead, the hold and the joint release
``bn_sync2_chk``       ``bn_sync2``     Gray steps, latency, known outputs
``bn_ram_1p_chk``      ``bn_ram_1p``    Known enables, addresses in range
``bn_ram_1r1w_chk``    ``bn_ram_1r1w``  Known enables and data, addresses in range, no read and write of one
                                        address
``bn_tier_link_chk``   ``bn_tier``      Every horizontal link from the nets between two tiles, one
                                        ``bn_tier_link_pair_chk`` per pair with a ``bn_link_chk`` and a
                                        ``bn_hold_chk`` per direction
=====================  ===============  =======================================================================

The testbench checkers are ``bn_axi_if_chk`` (AXI handshakes at every port),
``bn_apb_chk`` (APB handshakes), ``bn_route_legal_chk`` (every hop against the
routing model) and the assertions of ``bn_pctl_model`` (the power controller
handshake).

A link can go down while its router runs, and ``bn_flow_chk`` then follows the
link rules of the specification. Every ledger restarts at the router's own
reset. A horizontal output whose receiver drops ``ready`` restarts at zero
credits and sends nothing until it returns (``no_flit_down``), and an input
whose sender drops ``alive`` returns no credit until it returns
(``no_credit_down``). A horizontal link that falls while the router runs
belongs to a neighbor that powers off (``down_by_off``), so every credit must
be home both ways (``off_out_home``, ``off_in_home``). Up and Down keep their
counts across a session end. A vertical neighbor that powers off ends its
session while it reads ``sleep`` = 1, so its credits must be home and no
packet open (``vert_off_in_home``, ``vert_off_out_closed``), and nothing is
sent there until its session is up again with ``sleep`` = 0
(``vert_off_quiet``). That rule judges a session end only after 5 router
cycles of ``sleep`` with the session up, or from an idle router, because
after a far ``por_n`` the far ``sleep`` can rise first. A tier reset that
begins while a horizontal neighbor drains is counted at the start of its link
reset (``reset_while_draining``), with no claim on the credits.
``rsp_progress`` requires a response flit to leave within 16 cycles while
every output holds credit on both response VCs toward an awake neighbor.

Each flow checker counts the events that reach its rules through DPI-C
(``dv/common/bn_chk_count.cpp``), and every mesh run prints ``flow checker:
<rule> reached N times``. A run fails for each rule named in ``+flow_rules``
that was never reached. The power-off runs of ``mesh_small`` name
``no_flit_down``, ``no_credit_down``, ``off_out_home``, ``off_in_home`` and
``vert_off``, ``drain_abort_writes`` names ``vert_off``, and
``reset_while_draining`` names ``reset_while_draining`` and ``vert_off``.

Power management
----------------

``bn_pwr`` is checked against a model of its states in its own testbench. The
tile, tile pair and tile stack testbenches check the neighbor handshake at
the pins, and the mesh scenarios check what is seen at the tier ports: each
tile's ``pwr_state_o``, ``pctl_off_req`` and ``pctl_off_ack``, and the bond
fields of every vertical link.

``dv/common/bn_pctl_model.sv`` stands in for the tile's power controller and
answers ``pctl_off_req`` after 20 to 80 cycles (``+pctl_lat_min``,
``+pctl_lat_max``). Its assertions check the four-phase handshake, and the
mesh testbench adds that a tile never reports Active or Clock-gated while its
request or acknowledge is high.

Power controller (dv/unit/pwr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model in ``tb_pwr.sv`` follows the nine internal states and checks
``state_o``, ``pctl_off_req_o``, ``iso_o``, ``sleep_o``, ``links_on_o``,
``router_rst_n_o`` and ``router_en_o`` in every cycle. Neighbors raise
``hold_all_i`` a few cycles after ``sleep_o`` and drop it once ``sleep_o``
falls, and the router domain reports ``router_up_i`` a few cycles after its
reset ends. ``+trace`` prints every cycle.

=====  =============================  ================================================================  ======
Items  Test                           Checks                                                            Result
=====  =============================  ================================================================  ======
A4     ``pwr_sleep_wake``             Idle count to gating, arrival and wake while gated, aborts from   Pass
                                      DRAIN and ISOLATE, the power-off handshake, wake from Off,
                                      random inputs. Fails unless every arc of the state diagram was
                                      taken.
A4     ``pwr_thresholds``             Both thresholds 0, a gate threshold of 1 and of 65,535, an off    Pass
                                      threshold of 0, adjacent thresholds, a threshold lowered while
                                      counting
C1     ``pwr_commit_gate``            Wake, arrival and busy in the cycle that would end with gating,   Pass
                                      and a wake in the first gated cycle (three cover counts, each
                                      non-zero)
C1     ``pwr_commit_off``             Wake and arrival in the power-off commit cycle, a wake in         Pass
                                      ISOLATE and a wake held from OFF_REQ (four cover counts)
A4     ``pwr_off_handshake``          Twelve power cycles with controller latencies of 20 to 80 cycles  Pass
R      ``pwr_reset_states``           Reset in each of the nine states, then a wake in the first cycle  Pass
                                      after it (``PWR-11``, DR-19)
A4, R  ``pwr_random_1``,              Random inputs within the neighbor rules, with resets, at a slow   Pass
       ``pwr_random_2``               and a fast pace
C1     ``pwr_stale_hold``             The answer to the old request stays up for 10 to 13 cycles after  Pass
                                      ``sleep_o`` falls. ``sleep_o`` must not rise again until
                                      ``hold_none_i`` is 1 (``PWR-10``).
=====  =============================  ================================================================  ======

Tile (dv/unit/tile_pwr)
~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_pwr.sv`` runs one ``bn_tile`` (node 0) with a slice model, the
power controller model and four plane neighbors that are off: each drives
``sleep`` = 1 and answers the tile's ``sleep`` with ``hold`` after a lag.

=====  =============================  ================================================================  ======
Items  Test                           Checks                                                            Result
=====  =============================  ================================================================  ======
A4     ``tile_gate``                  Gating after idle, the wake penalty (limit 10 cycles), a reset    Pass
                                      while gated, every clock stopped at the end
A4     ``tile_off``,                  Three power cycles with links down at the off request, each       Pass
       ``tile_off_fast``              woken by a read and followed by a write, the second with a
                                      controller that answers at once (``PWR-06``)
C1     ``tile_off_sweep``             A read presented 0 to 11 cycles after ``sleep`` rises, meeting    Pass
                                      the drain, the commit, ISOLATE, OFF_REQ and Off (``PWR-02``)
C1     ``tile_stale_hold``            After a wake the neighbors' ``hold`` stays high for 250 cycles.   Pass
                                      The tile waits at Clock-gated and drains only once every hold
                                      reads 0 (``PWR-10``).
R      ``tile_reset_off``             A tile reset with the off request waiting, while Off and while    Pass
                                      power returns (``PWR-11``), then a read and a write
=====  =============================  ================================================================  ======

Tile pair and stack (dv/unit/tile_pair, dv/unit/tile_stack)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_pair.sv`` joins two tiles through their East and West ports (a
2x1x1 mesh), each with its own slice and power controller model, and runs the
power model's two-router cases. ``dv/unit/tile_stack`` runs the same
testbench with the second tile above the first (1x1x2), through the bond on
one clock, as the ``stack_`` tests. Every read must return the data the
slice holds.

=====  ====================================  ========================================================  ======
Items  Test                                  Checks                                                    Result
=====  ====================================  ========================================================  ======
C1     ``pair_abort_both``,                  Both tiles drain together and each reads the other's      Pass
       ``stack_abort_both``                  slice 0 to 9 cycles after the drain (``PWR-04``). In the
                                             stack the drains also abort while the far ``hold`` is in
                                             its synchronizer (``PWR-03``).
C1     ``pair_in_flight``,                   A write and a read toward a tile in the cycles around     Pass
       ``stack_in_flight``                   its drain (``PWR-09``)
C1     ``pair_wake_beside_drain``,           A tile woken from Off while its neighbor drains, at 16    Pass
       ``stack_wake_beside_drain``           offsets (``PWR-05``)
C1     ``pair_gated_neighbor``,              A clock-gated tile beside a tile that powers off and      Pass
       ``stack_gated_neighbor``              back, then traffic both ways (``PWR-07``)
C1     ``pair_both_off``,                    Both tiles off and a write from one to the other. The     Pass
       ``stack_both_off``                    first is Active while the second is still Off or Waking
                                             (``PWR-08``).
R      ``pair_reset_first``,                 ``bn_rst_seq`` and ``bn_recover`` drive both tiles        Pass
       ``stack_reset_first``                 through ``rst_n`` and ``por_n`` with the link reset
                                             released from two cycles before to two after the core
                                             reset, a reset of another tier over the bond with a read
                                             in flight, and the router domain reset after Off. After
                                             each, both tiles present a write and a read in the first
                                             cycle. AW and AR are taken in that cycle, all four
                                             complete OKAY, and both epochs are as the Interface
                                             Specification states (section Reset inputs).
=====  ====================================  ========================================================  ======

Mesh scenarios
~~~~~~~~~~~~~~

The scenarios are in ``dv/top/mesh/tb_mesh_scn_pwr.svh``. The wake penalty
is the latency of a request from its port handshake to the slice port
through sleeping routers, less that of the same request sent 12 cycles
behind a warm request on the same path. The power-off runs write
``OFF_THRESHOLD`` through the register port (``+off_threshold``, 800 on the
2x2x4 mesh and 4,000 on the 4x4x4 mesh), except ``mesh/pwr_wake_off``. A
monitor checks the handshake on every vertical link from the raw bond outputs
of both tiers: ``sleep`` rises only while the far ``hold`` reads 0 and falls
only while it reads 1, ``hold`` rises only while ``sleep`` reads 1 and falls
only while it reads 0, and ``pctl_off_req`` rises only while every bond
``hold`` toward the tile reads 1. A vertical link between two clock-gated
routers must not move for 100 cycles, and a link with an end off must be
still from 16 cycles after the later session end. ``+trace_handshake=1``
prints every edge.

======  ===================================  ==================================================  =============
Items   Test                                 Checks                                              Result
======  ===================================  ==================================================  =============
A4      ``pwr_idle_gate`` (both)             After 2,000 idle cycles every tile is Clock-gated   Pass
                                             or Off, every vertical link is still and no
                                             power-off is requested
A4      ``pwr_wake_gated`` (both, full at    Wake penalty of 10 cycles or fewer on the local     Pass, 4x4x4
        4x4x4)                               path, one hop each way and corner to corner         not run
A4, I2  ``pwr_random_gate``,                 Random traffic in rounds with idle gaps, powered    Pass, 4x4x4
        ``pwr_random_off`` (both, full at    off after every second round. Gate, wake and        not run
        4x4x4)                               power-cycle counts must be non-zero.
C1      ``pwr_commit_gate``,                 A read of the node's own slice swept across the     Pass, 4x4x4
        ``pwr_commit_off`` (both, full at    calibrated commit cycle. A request up to the        not run
        4x4x4)                               commit keeps the router awake, and both cover
                                             counts must be non-zero.
C1      ``commit_neighbor_gate`` (both,      As ``pwr_commit_*`` with a write from the west      Gate runs
        full at 4x4x4),                      neighbor or the node below, so the wake arrives     pass, off
        ``commit_neighbor_west_off``,        over a link. A wake seen before the cycle before    runs not run
        ``commit_neighbor_below_off``        ``pctl_off_req`` rises fails the run.
        (2x2x4, full)
A4      ``pwr_wake_off`` (both, full at      Every tile Off. A corner-to-corner read wakes       Pass, 4x4x4
        4x4x4)                               exactly the routers of its path, and its added      not run
                                             latency is printed.
A4      ``pwr_off_path`` (both, full at      Three reads into a mesh that is Off. The routers    Pass, 4x4x4
        4x4x4)                               that leave Off are those of the routing model's     not run
                                             path.
R       ``pwr_reset_gated`` (2x2x4),         A tier reset while every router sleeps, traffic     Pass, 4x4x4
        ``pwr_reset_off`` (both, full at     from the first cycle after it, then gating again    not run
        4x4x4)
R, A4   ``pwr_reset_first_gated_rst``,       ``rst_n`` or ``por_n`` of one tier, or ``rst_n``    Pass
        ``pwr_reset_first_gated_por``,       of every tier, while the routers outside one busy
        ``pwr_reset_first_gated_all``,       tier are Clock-gated, Off or Waking, with the
        ``pwr_reset_first_off_rst``,         first-cycle checks of ``reset_first_*``
        ``pwr_reset_first_off_por``,
        ``pwr_reset_first_off_all``,
        ``pwr_reset_first_waking_rst``,
        ``pwr_reset_first_waking_por``,
        ``pwr_reset_first_waking_all``
        (2x2x4)
A4, A5  ``pwr_phase_half``,                  Six bursts, each followed by idling until every     Pass
        ``pwr_phase_sweep_a``,               router is gated or Off, at half a cycle, at
        ``pwr_phase_sweep_b``,               offsets down to 1 ps and drifting. Every event
        ``pwr_phase_sweep_c``,               count non-zero, ``POISON_COUNT`` and
        ``pwr_phase_drift_fwd``,             ``STALE_COUNT`` 0.
        ``pwr_phase_drift_back`` (2x2x4)
C1      ``pwr_stale_hold`` (both, full at    ``PWR-10``: routers drain again right after a wake  Pass, 4x4x4
        4x4x4)                               and a tier reset, with controller ramps of 100 to   not run
                                             300 cycles. No ``sleep`` rises on a ``hold`` still
                                             high, and the cover count must be non-zero.
A4      ``pwr_load`` (2x2x4,                 Uniform traffic at 5 % load, 3:1 reads to writes    README
        ``make enable-count``)
C1      ``drain_abort_writes`` (2x2x4)       DR-21: two 9-flit writes into node 4 pushed on      Pass
                                             each of 14 cycles around its ``sleep`` edge. Both
                                             complete and read back.
R       ``reset_beside_off`` (2x2x4)         DR-22: tier 2 reset while tier 1 is Off. Every      Pass
                                             tier leaves recovery with tier 1 still Off.
C1      ``reset_while_draining`` (2x2x4)     Tier 1 reset on each of 24 cycles around node 4's   Pass
                                             drain, with its neighbors kept awake
I1      ``dr17_woken_pick`` (both)           DR-17: a read beside a fixed pick that is Off and   Pass
                                             being woken leaves on the pick, and beside the
                                             same pick not woken leaves toward the awake router
                                             above
======  ===================================  ==================================================  =============

The runs for the review of the power-off handshake are in
``dv/top/mesh/tb_mesh_scn_review.svh`` and ``tb_mesh_scn_dr17.svh``.

=====  ====================================  ========================================================  ======
Items  Test                                  Checks                                                    Result
=====  ====================================  ========================================================  ======
C1     mesh_small ``drain_abort_writes``     DR-21. Only tier 1 powers off. Nodes 0 and 8 each write   Pass
                                             9 flits to node 4's slice, pushed on each of 14 cycles
                                             around the rising edge of node 4's ``sleep`` on the
                                             bond. Both writes complete within 3,000 cycles and read
                                             back, and the cover count must be non-zero.
R      mesh_small ``reset_beside_off``       DR-22. Tier 2 is reset while every router of tier 1 is    Pass
                                             Off. Every tier leaves recovery with tier 1 still Off,
                                             then traffic completes.
DR-17  mesh_small ``dr17_woken_pick``, mesh  DR-17. A read selected while the fixed pick is Off and    Pass
       ``dr17_woken_pick``                   being woken must leave on the fixed pick (the router
                                             above routes nothing before the read reaches its slice),
                                             and with the fixed pick Off and not woken it must leave
                                             toward the awake router above.
=====  ====================================  ========================================================  ======

Flop-cycles under enable
~~~~~~~~~~~~~~~~~~~~~~~~

``make enable-count`` measures the router's flop-cycles under clock enable
against the ungated count:

1. Yosys reads ``rtl/bn_tile.f`` as synthesis does (``BN_ASAP7``), lowers it
   to single-bit flops and counts the flops behind each ``bn_clk_gate`` and
   on the ungated clock (``scripts/enable_flops.tcl``,
   ``scripts/enable_flops.py``). A flop belongs to the router when its name
   is under ``u_router``.
2. The 2x2x4 mesh is built with a counter bound to every ``bn_clk_gate``
   (``dv/common/bn_clk_gate_count.sv``) and runs ``pwr_load`` for 20,000
   cycles after a warm-up. Each counter counts the cycles in which its input
   clock ticks with the enable high.
3. The ratio is the sum over gates of flops times enabled cycles, plus the
   ungated router flops times all cycles, over all router flops times all
   cycles.

The target fails when a figure cannot be obtained or the router ratio is
above 15 %. ``make power`` reads the tile netlist of ``make synth`` and the
VCD of one tile from the same run into OpenSTA at the slow corner. Both run
outside CI, and their figures are in the README (Router flop-cycles under
enable and Tile power).

Protocol model counterexamples
------------------------------

Every fault that a protocol model found in an earlier rule has a test.

========================  ===================================  =====================================  ======
Fault                     What it breaks                       Test                                   Result
========================  ===================================  =====================================  ======
``EARLY_SLVERR``          A write performed after its SLVERR   mesh_small ``reset_write_order``       Pass
``LOCAL_RECOVERY``        A dropped write from a reset tier    ``local_recovery``,                    Pass
                          lands after newer traffic            ``local_recovery_por``, the
                                                               late-write check
``KEEP_SLICE``            An old slice answer paired with a    mesh_small ``reset_stale_read_dst``,   Pass
                          new request                          ni_tgt ``ni_tgt_reset``
``NO_BYPASS``             A tail released while the same ID    ni_init                                Pass
                          allocates                            ``ni_init_same_id_alloc_release``
``NO_PICK_STALL``         One slot released twice              ni_init ``ni_init_release_pick``       Pass
``PWR-02`` to ``PWR-09``  The two-router power cases           tile_pwr, tile_pair, tile_stack        Pass
                                                               (above)
``PWR-10``                A stale ``hold`` at DRAIN entry      ``pwr_stale_hold`` (pwr, mesh_small),  Pass
                                                               ``tile_stale_hold``
``PWR-11``                A reset during the power controller  pwr ``pwr_reset_states``, tile_pwr     Pass
                          handshake                            ``tile_reset_off``
========================  ===================================  =====================================  ======

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/proofs.txt``
and ``make formal-full`` those in ``dv/formal/proofs_full.txt``, outside CI,
each under the time limit of its line. Each prints a line per proof as it
starts and ends, then ``PASS`` with its depth (or ``unbounded`` for a proof
in ``prove`` mode), ``FAILED`` with the first failed assertion, or ``KNOWN``
for a proof in ``dv/known_failing.txt``, and ends with ``N passed, N
failed``. A failed assertion, an unreached cover, an error, an undecided
result and a time-out all fail the target, and it stops at once if ``sby``,
``yosys``, ``yosys-smtbmc``, ``yosys-abc``, ``yices-smt2`` or ``bitwuzla`` is
missing. Every proof runs with ``multiclock on``, so a clock cycle takes two
solver steps.

Harnesses
~~~~~~~~~

=====================================  =========================================================================
Harness                                Design under proof
=====================================  =========================================================================
``bn_fv_router`` (``router.sby``)      One ``bn_router`` of the 2x2x2 mesh. With ``NODE=64`` a free constant
                                       places it at any of the eight nodes. Every port facing a neighbor has a
                                       formal source and receiver, and an edge port is tied off as ``bn_tier``
                                       ties it. Balanced routing. With ``RSP_ONLY`` every source sends responses
                                       only.
``bn_fv_vlink`` (``vlink.sby``)        Two ``bn_vlink`` joined through the bond, both directions, each on its
                                       own tier clock, in step (phase 0), half a cycle apart, or drifting. With
                                       ``SKEW`` the bond arrives half a cycle late except the FIFO entry. Each
                                       formal source stands for the router's S2 stage, and a register for its
                                       output register. With ``INDUCT`` it adds the invariants of the induction
                                       proofs.
``bn_fv_xbar_out`` (``xbar_out.sby``)  One ``bn_xbar_out``, with free inputs for the allocator, the S2 read and
                                       the receivers, bound by the contract in section Composition of the proofs
``bn_fv_mesh`` (``mesh.sby``)          The whole 2x2x2 mesh: eight ``bn_router`` and four ``bn_vlink`` pairs on
                                       one clock, with free sources and receivers at every Local port
``bn_fv_inport`` (``inport.sby``)      One ``bn_inport`` in each tile form: horizontal (``DEPTH`` 5), vertical
                                       (``DEPTH`` 8, ``CREDIT_REG`` 0) and split Local (``SPLIT`` 1)
``bn_fv_alloc`` (``alloc.sby``)        One ``bn_alloc`` with every input free, except that the ``switch`` tasks
                                       hold the chosen input's granted VCs ready
``bn_fv_route`` (``route.sby``)        ``bn_route`` against a routing model written from the Interface
                                       Specification (section Routing)
``bn_fv_rsp_turns`` (``router.sby``)  One ``bn_alloc`` with every input free, for the count of response VC
                                       grants that a waiting head can lose (section Response bound of one
                                       router)
=====================================  =========================================================================

The harnesses make these abstractions:

* The payload is cut to the header and one bit (``BN_FLIT_DATA_W`` 98,
  ``BN_FLIT_SIDE_W`` 2), because routers and links move it without reading
  it. The ``lean`` router tasks also drop every bit outside the cone of a
  property. Storage is the flop model behind ``bn_ram_1r1w``.
* ``bn_cost`` is a stub that draws a free rank for every lookup, so cost
  selection also stands for buffer-level selection. Power management is held
  Active, and each end is reset once at the start.
* Sources send only with a credit, keep each VC's packets whole and carry
  legal route fields (``dv/formal/bn_fv_pkg.sv``). Receivers advertise their
  depth after reset and return a credit per flit, the response class drains
  at once, and an open response packet is sent whenever its credit is there.
* The solver picks one packet to follow (a free constant), so a property of
  the chosen packet holds for every packet. In the ``fill`` tasks each sender
  writes free cost entries instead of flits.

Properties
~~~~~~~~~~

A monitor (``bn_fv_link_mon``) on every link keeps the sender's credit count
from the link wires. Each property is also written as concurrent SVA in a
bound checker and runs in every simulation.

=========================  ===============================================  ===================================
Property                   Rule                                             Concurrent SVA in simulation
=========================  ===============================================  ===================================
``credit_conserved_in``    Router input: the source's credits, occupied     ``a_credit_conserved``
                           slots, freed slots not yet returned and a        (``bn_credit_chk``)
                           returning credit add up to the depth
``credit_conserved_out``   Router output: the counter, flits granted and    ``a_credit_count``
                           not taken, the receiver's occupied and           (``bn_credit_out_chk``),
                           unadvertised slots and a returning credit add    ``a_credit_conserved`` at the far
                           up to its depth                                  input
``credit_spend``           A flit is sent on a VC only with a credit for    ``credit_spend`` (``bn_flow_chk``)
                           it
``credit_bound``           The sender's count never exceeds the receiver's  ``credit_bound``,
                           depth                                            ``credit_bound_out``
``packet_head``            A flit on a VC with no open packet is a head     ``packet_head``,
                                                                            ``a_link_head_outside``
                                                                            (``bn_xbar_out_chk``)
``packet_body``            A flit on a VC with an open packet is not a      ``packet_body``,
                           head                                             ``a_link_body_inside``
``class_isolation``        A head travels on a VC of its own class          ``a_class_isolation``
                                                                            (``bn_class_chk``)
``write_on_req0``          A write request head travels on REQ0             ``a_write_on_req0``
``read_on_req1``           A read request head travels on REQ1              ``a_read_on_req1``
``chosen_once``            The chosen head crosses each link at most once   ``flit_no_duplicate``
``chosen_order``           The chosen packet's flits cross each link on     ``flit_no_duplicate``
                           its head's VC, in order
``chosen_contiguous``      Between the chosen head and tail, every flit on  ``packet_head``, ``packet_body``
                           that VC is the chosen packet's
``chosen_left_once``       A chosen flit leaves only after it entered, and  ``flit_no_duplicate``,
                           once                                             ``flit_no_loss``
``chosen_progress``        A chosen response flit leaves within ``BOUND``   ``rsp_progress``
                           cycles: 778 in the router harness, 9 of the
                           receiving tier in the link pair
``fifo_fill``              The sender's view of its FIFO holds at most      ``a_fill_max``
                           ``FILL_MAX`` entries while the link is up        (``bn_vlink_fill_chk``)
``credit_held_out``        The output stage's credits and flits in S2 and   ``a_credit_count``
                           the output register match the link, so a
                           granted flit leaves once
``vc_owned``               An output VC is owned from its allocation to     ``a_busy_owned``,
                           its tail's grant, by one packet                  ``a_owner_single``
``credit_conserved_bond``  Per direction and VC of a link pair, every       None whole. ``a_credit_conserved``
                           credit and flit is in exactly one place, 8 in    checks the far input's part.
                           all
``flits_conserved_bond``   Each flit given a FIFO slot is read out once,    ``a_read_written``,
                           the claimed slot included                        ``a_fifo_overflow``,
                                                                            ``a_claim_stored``,
                                                                            ``a_claim_slot`` (``bn_vlink_chk``)
``fifo_no_overwrite``      The sender never holds more than 8 unread        ``a_fifo_bound``
                           entries
=========================  ===============================================  ===================================

Unit proofs
~~~~~~~~~~~

The input port, the allocator and the route function are each proved alone
by k-induction. Their neighbors are free inputs restricted to the rules the
neighbors keep, and every strengthening invariant is itself an assertion. An
invariant over the unit's own state is also in its bound checker
(``bn_inport_chk``, ``bn_alloc_chk``).

The input port proof follows one marked flit on one VC and shows the slot
accounting (``inport_slots_conserved``, ``inport_credits_match_reads``,
``inport_owed_flag``, ``inport_read_credit``, ``inport_stored_match``),
pointers (``inport_pointers_in_range``, ``inport_pointers_apart``), packet
framing (``inport_empty_between_packets``, ``inport_packets_whole``,
``inport_front_matches``, ``inport_flags_match``), the marked flit's place
(``inport_mark_only_tracked``, ``inport_tracked_in_slot``,
``inport_tracked_ahead``, ``inport_mark_once``) and its exit
(``inport_exit``, ``inport_exit_mark``, ``inport_exit_tracked``,
``inport_exit_head``, ``inport_read_order``). The route fields that the port
writes into a head and its output choice are not part of these proofs.

The allocator proof shows one-hot grants (``alloc_input_onehot``,
``alloc_output_onehot``, ``alloc_vc_onehot``, ``alloc_vc_column_onehot``,
``alloc_one_grant_per_input``, ``alloc_grant_has_flit``), credits and classes
(``alloc_grant_credit``, ``alloc_class_isolation``, ``alloc_vc_class``,
``alloc_owned_class``), the response VC bound (``alloc_rsp_wait_ranked``,
``alloc_rsp_wait_bound``) and, in the ``switch`` tasks, the switch bound
(``alloc_sa_masks_closed``, ``alloc_sa_granted_bids``,
``alloc_sa_streak_ranked``, ``alloc_sa_other_wins_ranked``,
``alloc_sa_wait_ranked``, ``alloc_sa_wait_bound``). A response VC that asks
one output with a free credited VC in 14 cycles in a row is granted, because
each output's arbiter has 14 requesters and the loser's rank falls with every
lost cycle. A VC that owns its output VC and bids high moves within 100
cycles, by the same rank argument at the output and at the input.

In simulation the same invariants are ``a_slot_total``, ``a_count_max``,
``a_owed_flag``, ``a_read_credit``, ``a_no_overflow``, ``a_no_underflow``,
``a_pointer_range``, ``a_pointer_distance``, ``a_empty_between_packets``,
``a_oldest_head``, ``a_newest_tail``, ``a_slot_chain``, ``a_front_copy`` and
``a_read_head_first`` (``bn_inport_chk``), and ``a_switch_onehot``,
``a_vc_onehot``, ``a_vc_column_onehot``, ``a_one_per_input``,
``a_grant_has_flit``, ``a_grant_credit``, ``a_vc_kind``, ``a_alloc_free``,
``a_owned_class``, ``a_rsp_wait_ranked``, ``a_rsp_wait_bound``,
``a_sa_masks_closed``, ``a_sa_held_bids``, ``a_sa_streak_ranked``,
``a_sa_other_wins_ranked``, ``a_sa_wait_ranked`` and ``a_sa_wait_bound``
(``bn_alloc_chk``). The link pair's induction invariants are in
``bn_fv_vlink`` under ``INDUCT``, with simulation forms ``a_owe_sign``,
``a_link_state``, ``a_claim_flit``, ``a_claim_stored`` and ``a_claim_slot``
(``bn_vlink_chk``), and the output stage's in ``a_busy_owned``,
``a_owner_single`` and ``a_count_within_depth`` (``bn_xbar_out_chk``).

The route proof takes the node, destination, input port and mode as free
constants, over the 2-bit coordinates of the 4x4x4 mesh, and shows
``route_minimal``, ``route_legal``, ``route_pick``, ``route_xyz``,
``route_injection_live``, ``route_nonempty`` and ``route_exact`` (the set is
the largest set of minimal legal directions with no dead end).

Results
~~~~~~~

=============================  ===========  =============================  ===================
Task                           List         Depth                          Result
=============================  ===========  =============================  ===================
``route_prove``                formal       Unbounded                      Pass
``alloc_prove``                formal       Unbounded                      Pass
``alloc_switch_prove``         formal       Unbounded                      Pass
``alloc_cover``                formal       16 steps                       Pass
``alloc_switch_cover``         formal       30 steps                       Pass
``inport_horiz_prove``         formal       Unbounded                      Pass
``inport_vert_prove``          formal       Unbounded                      Pass
``inport_local_prove``         formal       Unbounded                      Pass
``inport_horiz_cover``         formal       30 steps                       Pass
``inport_vert_cover``          formal       30 steps                       Pass
``inport_local_cover``         formal       30 steps                       Pass
``xbar_out_prove``             formal       Unbounded                      Pass
``xbar_out_cover``             formal       24 steps                       Pass
``vlink_prove_phase0``         formal       Unbounded, ``fifo_fill`` at 5  Pass
``vlink_prove_half``           formal       Unbounded, ``fifo_fill`` at 4  Pass
``vlink_cover_induct_phase0``  formal       64 steps                       Pass
``router_rsp_any``             formal       14 steps (cycle 6), any node   Pass
``router_cover_any``           formal       12 steps                       Pass
``router_turns_prove``         formal       Unbounded (k-induction)        Pass
``router_turns_cover``         formal       16 steps                       Pass
``vlink_rsp_phase0``           formal       64 steps (cycle 31)            Pass
``vlink_rsp_half``             formal       64 steps (cycle 31)            Pass
``vlink_rsp_skew``             formal       64 steps (cycle 31)            Pass
``vlink_cover_phase0``         formal       64 steps                       Pass
``vlink_fill_skew_half``       formal       80 steps, ``fifo_fill`` at 6   Pass
``vlink_fill_phase0``          formal-full  80 steps, ``fifo_fill`` at 5   Pass
``vlink_fill_skew_phase0``     formal-full  80 steps, ``fifo_fill`` at 5   Pass
``vlink_fill_half``            formal-full  80 steps, ``fifo_fill`` at 4   Pass
``vlink_fill_reached_phase0``  formal-full  80 steps, cover of 5           Pass
``vlink_fill_reached_half``    formal-full  80 steps, cover of 4           Pass
``vlink_fill_reached_skew``    formal-full  80 steps, cover of 6           Pass
``vlink_bond_skew``            formal-full  64 steps                       Pass
``router_full_node0_eager``    formal-full  18 steps (cycle 8), node 0     Pass
``router_safety_node0``        formal-full  22 steps (cycle 10), node 0    No failure, stopped
``router_rsp_only_node0``      formal-full  22 steps (cycle 10), node 0    Pass, bound not reached
``mesh_bmc``                   formal-full  17 steps (cycle 8)             No failure, stopped
=============================  ===========  =============================  ===================

The README gives the formal results and their make targets (Measured
results, Formal proofs), and the Known Issues the depth of each bounded
proof. The proofs of the boundary rules (``inport_vert_return_prove``, the
``read_prove`` and ``ram`` tasks and ``ni_tgt_prove``) are listed in
section Composition of the proofs. ``router_rsp_only_node0`` checks the
bound of 778 cycles (section Response bound of one router), which no flit
can reach within 22 steps. ``router_rsp_whole_node0``, deep enough for a
9-flit packet (30 steps), is in no list: it passed steps 0 to 22 and was
undecided at step 23.

FIFO occupancy
~~~~~~~~~~~~~~

The ``fill`` tasks bound the occupancy of the crossing FIFO as its sender sees
it (write pointer less the synchronized read pointer). With the bond on
time, ``vlink_prove_phase0`` and ``vlink_prove_half`` prove 5 entries at phase
0 and 4 at half a cycle in every cycle. With a late bond at half a cycle, 6
entries are reached (``vlink_fill_reached_skew``) and no trace of 80 steps
passes 6 (``vlink_fill_skew_half``). The largest occupancy found is therefore
6 entries, which ``a_fill_max`` checks in simulation and cover point
CP-LK-05 asks for. The FIFO keeps its eight entries (Design Guide, section
Cost network).

Composition of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh rules are proved piece by piece. Each unit or link is proved alone,
with the rules its neighbors keep at the shared wires taken as assumptions,
and each such assumption must in turn be a property proved of the
neighbor. A rule proved by induction holds in every cycle after reset, not
only to a depth.

The table lists every assumption at a boundary, the unit that keeps it and
the proof that discharges it. The Unit proofs section gives the input
buffer, allocator and route proofs, and section Proofs of the boundary rules
below gives the proofs written for this table. An assumption that neither
lists is not discharged.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - Assumption
     - Assumed by
     - Kept by
     - Discharged by
   * - An output VC is allocated only while free and holding a credit
       (``alloc_free``)
     - ``xbar_out_prove``
     - ``bn_alloc``
     - Allocator unit proof. In simulation, ``a_alloc_only_free``.
   * - A flit is granted on VC v only with a credit for v, or on Up and
       Down a credit arriving in that cycle (``grant_credit``)
     - ``xbar_out_prove``
     - ``bn_alloc``
     - Allocator unit proof. In simulation, ``a_no_send_without_credit``.
   * - A granted flit's output VC is allocated to its packet
       (``grant_owned``), and the grants on one output VC form whole
       packets (``grant_whole``)
     - ``xbar_out_prove``
     - ``bn_alloc`` with ``bn_inport``
     - Allocator unit proof. In simulation, ``a_send_owned``,
       ``a_head_outside_packet`` and ``a_body_inside_packet``.
   * - An input wins at most one output a cycle (``grant_one_input``)
     - ``xbar_out_prove``
     - ``bn_alloc``
     - Allocator unit proof
   * - The flit read in S2 is the one granted in S1 (``read_matches``)
     - ``xbar_out_prove``
     - ``bn_inport`` and its storage wrapper
     - ``inport_horiz_read_prove``, ``inport_vert_read_prove`` and
       ``inport_local_read_prove`` with the flop array, and
       ``ram_horiz_prove`` and ``ram_vert_prove`` for the register-file
       macros that hold the horizontal and vertical arrays under
       ``BN_ASAP7``. The allocator passes the granted VC's front tail flag
       to the output stage by wiring (``sa_tail``), which no proof checks.
       In simulation, ``a_tail_matches`` and ``a_no_same_address``.
   * - A receiver returns a credit only while it holds one, so the link's
       returned credits less its flits never pass the depth
       (``credit_held``)
     - ``xbar_out_prove``
     - ``bn_inport``, ``bn_vlink``, both NIs
     - Horizontal inputs: input port proof. Up and Down:
       ``vlink_prove_phase0``, ``vlink_prove_half``. The NIs: not
       discharged.
   * - The router sends on Up or Down only with a credit and keeps packets
       whole
     - ``vlink_prove_*``
     - ``bn_xbar_out``
     - ``xbar_out_prove``
   * - The S2 valid and VC brought out for Up and Down reach the output
       register one cycle later
     - ``vlink_prove_*``
     - ``bn_xbar_out`` and the tile's clamp
     - ``ahead_up``, ``ahead_down`` in ``router_rsp_any`` to 14 steps. The
       clamp is in no proof. In simulation, ``a_claim_flit``.
   * - The router input holds its depth and returns one credit per flit
     - ``vlink_prove_*``
     - ``bn_inport``
     - Input buffer unit proof, and ``credit_conserved_in`` to 14 steps.
       Note that the formal receiver returns a slot's credit two cycles
       after it drains the flit at the earliest, while ``bn_inport`` on Up
       and Down returns it in the cycle of the S1 read
       (``inport_return_owed``). The link pair proofs therefore do not
       cover a receiver as fast as the RTL.
   * - A vertical router input returns its whole depth after reset, one
       credit per VC a cycle (``input_advertises``)
     - ``vlink_prove_*``
     - ``bn_inport`` (advertising is tied on for Up and Down), with the
       allocator's read strobe
     - ``inport_vert_return_prove`` (``inport_return_owed``,
       ``inport_return_depth``). The input returns a credit on every VC in
       each of the first 8 cycles after its own reset. The link pair
       harness releases its receiver with the link, one cycle before the
       first credit, while in the tile the router domain leaves reset
       after the link on the power controller's power-up step, which no
       proof times. In simulation, ``a_owed_flag``.
   * - A head carries a destination and route fields that a legal minimal
       route gives at that input
     - ``router_*``, ``vlink_*``
     - ``bn_route`` upstream
     - Route proof, and the route testbench
   * - Response receivers drain, because the initiator reserved space
       before it issued
     - every ``chosen_progress``
     - ``bn_ni_init``
     - Not discharged. It is the stated assumption of the response bound.
   * - A source of an open response packet sends its next flit whenever it
       holds the credit
     - every ``chosen_progress``
     - ``bn_ni_tgt`` at injection, the upstream router inside the mesh
     - At injection, ``ni_tgt_prove`` (``ni_tgt_eager``): the target NI
       sends the next flit in the cycle after every cycle in which it holds
       the credit. Inside the mesh, not discharged as stated: the upstream
       router sends such a flit within 100 cycles
       (``alloc_switch_prove``) rather than at once.
   * - An input VC granted its output VC, or bidding at the high level,
       keeps its flit and the credit of its output VC until it moves
       (``alloc_sa_granted_bids``)
     - ``alloc_switch_prove``
     - ``bn_inport``, ``bn_xbar_out``
     - Input port proof and ``xbar_out_prove``. In simulation,
       ``a_sa_held_bids``, checked only while the flit is offered and its
       output VC holds a credit, because a link restart takes credits back.
   * - A head's chosen output is one of the seven ports
     - ``alloc_switch_prove``
     - ``bn_inport`` with ``bn_route``
     - Route proof. In simulation, ``a_sa_owned_port``.

Every proof also holds power management Active and resets each end once at
the start, and the link pair proofs by induction cover phase 0 and half a
cycle without skew or drift.

Proofs of the boundary rules
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three rules of the table above are proved by tasks of their own, which
``make formal`` runs. The ``prove`` tasks are k-induction (``smtbmc`` with
Bitwuzla), so each rule holds in every cycle after reset, and the ``cover``
tasks show that the harness reaches the case the rule is about. Times are
wall time with two proofs at a time on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 26 44 12 18

   * - Task
     - Rule
     - Depth
     - Result
   * - ``inport_vert_return_prove``
     - Vertical form (``DEPTH`` 8, ``CREDIT_REG`` 0). The credit the link
       sees (the owed flag with the allocator's read strobe added) is set
       exactly while a slot of that VC is owed or read
       (``inport_return_owed``). While no flit has arrived on a VC since
       reset, the owed slots and the sender's credits add up to 8 with one
       credit in each of the first 8 cycles and none after
       (``inport_return_depth``).
     - k = 4 steps (2 cycles)
     - PASS (16 s)
   * - ``inport_horiz_read_prove``, ``inport_vert_read_prove``,
       ``inport_local_read_prove``
     - Each form of the input port with its flop array. The flit that
       leaves in S2 has the tail flag the allocator saw at the grant
       (``inport_exit_tail``, beside ``inport_exit_head``), and the followed
       flit leaves whole, with only the route fields of a head rewritten
       (``inport_exit_flit``, carried by ``inport_tracked_whole``). A read
       never meets a write on one slot (``inport_slot_apart``), and the
       array clock runs in the cycle after every read
       (``inport_clock_after_read``).
     - k = 4 steps
     - PASS (18 s, 29 s, 15 s)
   * - ``ram_horiz_prove``, ``ram_vert_prove``
     - ``bn_ram_1r1w`` at the input port's shapes (20 and 32 words of the
       291-bit product flit) with ``BN_ASAP7``, so seven columns of
       ``fakeregfile_32x46`` macros serve each array, read against a flop
       array with a held registered read. Accesses follow the input port's
       two rules above, and the array clock is gated as the input port gates
       it. Every written word matches in the macros
       (``ram_word_match``), the wrapper's read-valid flag follows the
       read of the cycle before (``ram_valid_follows``), and the read data
       equals the flop array's from the first read of a written word on
       (``ram_read_match``).
     - k = 4 steps
     - PASS (37 s, 57 s)
   * - ``ram_vert_cover``
     - A read that is held over a cycle with the array clock stopped, so
       the wrapper's hold register serves it.
     - 12 steps
     - PASS (9 s), in step 9
   * - ``ni_tgt_prove``
     - ``bn_ni_tgt_rsp`` with free slice answers, contexts and sleep
       requests, and a router input that stays up and returns only credits
       of slots it holds free. On each response VC the NI spends only
       credits it holds, keeps packets whole and sends the next flit of an
       open packet in the cycle after every cycle in which it holds the
       credit (``ni_tgt_eager``).
     - k = 4 steps
     - PASS (2 s)
   * - ``ni_tgt_cover``
     - The NI sends a body flit of a burst on credit.
     - 24 steps
     - PASS (2 s), in step 9

The macro views in ``dv/formal/bn_fv_regfile.sv`` follow the simulation
views of the lib testbench: the read data is a free value after any edge
without a read, and the clock gate cell latches its enable while the clock
is low. The Local input's halves hold 10 words each and stay in flops under
``BN_ASAP7``, so the flop proof covers them. Each new property failed its
proof on a copy with one fault: a return count one cycle short, an S2 read
that keeps a head's old route fields, a tail flag taken from the head flag,
a wrapper without its hold register, an array clock that stops right after
a read and an NI that stops draining while the router asks it to sleep.
The two wrapper faults also fail a bounded run of 12 steps.

Credit conservation and no loss, per link and VC
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A horizontal link joins an output of one router to an input of the next.
``xbar_out_prove`` shows that the output's credit counter plus the flits
in S2 and in the output register equal the credits the link has returned
less the flits it has carried, and that this never exceeds the depth. The
input buffer unit proof shows the receiving side's half of the same sum:
the occupied slots, the freed slots not yet returned and a credit in the
return register. Each proof assumes of the other only what the other
proves (``credit_spend`` one way, ``credit_held`` the other), so the whole
sum equals the depth in every cycle, as ``credit_conserved_out`` states it.
The same identity counts flits: every flit granted at the output is in S2,
in the output register or on the link exactly once, and the input buffer
proof carries it from there.

A vertical link adds the link pair between the same two proofs. The link
claims a FIFO slot when a flit enters the output register and writes the
entry a cycle later. The router's credits in ``credit_conserved_bond`` are
the output stage's counter plus its flit in S2, and the flit in the output
register is counted in the FIFO by its claimed slot. The sum therefore
holds the same terms as ``xbar_out_prove``'s, and the two proofs chain at
the Up and Down outputs, and the link pair and the input buffer proof
chain at the far router's input. ``flits_conserved_bond`` and
``fifo_no_overwrite`` show that each flit given a FIFO slot is read
exactly once and never overwritten first.

Credit conservation and no loss or duplication therefore follow for every
link and VC of the 2x2x2 mesh from proofs by induction, wherever the Unit
proofs section and the table above discharge the input buffer's and the
allocator's rows, and within the limits above. Inside a router, from the
input buffer to the crossbar, they rest on the input buffer proofs
(including the S2 read, with the macros under ``BN_ASAP7``) and on the
bounded router proof.

Response bound on the 2x2x2 mesh
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A response packet leaves the target NI at its source node, crosses the
routers of a minimal route and is taken by the initiator NI at its
destination. In the 2x2x2 mesh the longest route has three hops (the
diameter), so it crosses four routers, and one of its hops is vertical.
The bound counts cycles from a response flit on the Local input link of the
first router to the same flit on the Local output link of the last, where
the initiator takes it.

A router's term runs from the flit on its input link to the flit on its
output link. On a horizontal hop that output link is the next router's
input. On a vertical hop it is the input of the link pair, whose term ends
on the far router's input link. The terms therefore add with nothing
between them:

   T = B(r0) + B(r1) + B(r2) + B(r3) + L + I + E

.. list-table::
   :header-rows: 1
   :widths: 14 42 12 32

   * - Term
     - What it bounds
     - Cycles
     - Source
   * - B(r)
     - Wait of a response flit at router r, from its input link to its
       output link. With D the depth of the flit's input VC, L_o the credit
       loop behind its output (5 toward a horizontal neighbor or an NI, 8
       toward a vertical one), N the inputs that can send responses to the
       output (the linked neighbors, 3 in the 2x2x2 mesh, and one more for
       the Local output, because a tile may address its own slice), P = 9
       flits and k heads ahead of it in its input VC (at most D - 1):
       B = 3 + (D - 1) + (k + 1) ((2N + 1)(P + 1) + L_o).
     - At k = 0: 82 or 85 toward a router, 102 or 105 toward the
       initiator. At k = D - 1: 382, 397 or 610 toward a router, 482 or
       770 toward the initiator
     - Router proof. ``router_turns_prove`` proves by induction that at
       most 2N - 1 other response VCs are granted the output's VCs ahead of
       a waiting head. The other steps (one flit a cycle, the flits ahead in
       its own VC) are argued from the RTL, and ``router_rsp_only_node0``
       checks the bound only to 22 steps. It assumes that each response
       receiver returns every credit within L_o, that response senders are
       eager and that no request uses the switch. In simulation,
       ``a_rsp_wait`` (``bn_rsp_wait_chk``).
   * - L
     - Link pair, from the flit in the sender's output register to the
       flit on the far router's input link, in cycles of the receiving tier
     - 9
     - ``vlink_rsp_phase0`` and ``vlink_rsp_half``, bounded to 64 steps
       (cycles 0 to 31), so only for flits that enter in the first cycles
       after the link comes up (about cycle 20). No proof by induction. In
       simulation only the zero-load hop is measured (vlink and tile_rate
       tests).
   * - I
     - Injection: the target NI sends each further flit of an open
       response packet in the cycle after every cycle in which it holds the
       credit, so the first router's sources are eager
     - 0
     - ``ni_tgt_prove`` (``ni_tgt_eager``), by induction
   * - E
     - Ejection: the initiator takes every response flit in the cycle it
       arrives and returns its credit, so the last router's Local output
       drains
     - 0
     - The one stated assumption: the initiator reserves reorder-buffer and
       read-data space before it issues a request. No proof covers
       ``bn_ni_init``.

Every route of three hops has one router with a vertical output and one
with a vertical input, wherever the vertical hop lies, and its last router
sends to the initiator. The longest sum comes with the vertical hop last.
With up to D - 1 heads queued ahead at every router the figure is
382 + 382 + 397 + 770 + 9 = 1,940 cycles. A flit with no head ahead of it
in any input VC, behind 9-flit packets, has 354 + 9 = 363 cycles on every
route of three hops.

The figure is a bound only where every term's conditions hold. The router
term assumes receivers that return every credit within L_o. That holds at
the last router, whose Local output ends at the initiator (E). At the other
three routers the receiver is the next router's input, which returns a
credit in the cycle after the S1 read of its flit (``inport_read_credit``)
or in the cycle of the read on Up and Down (``inport_return_owed``). That
read can itself wait for the next router's own outputs, so the credit loop
behind an output inside the mesh is longer than L_o by up to the next
router's wait. Folding the next router's bound into L_o follows the
channel dependency graph of the response class backward from the NIs. That
graph is acyclic in every routing mode (route testbench), so the recursion
ends, but it has not been written out, and the 1,940-cycle figure holds
only under the stated condition at the first three routers. Inside the mesh
the routers' sources are not eager either: an upstream router sends the
next flit of an open packet within 100 cycles (``alloc_switch_prove``).
The term also leaves out request flits on the switch, so with requests in
flight it holds at no router, and the switch proof's 100 cycles per grant
is the only bound on what they add.

``bn_rsp_wait_chk`` (``rtl/chk/bn_rsp_wait_chk.sv``) is the simulation
twin of the composition. ``rtl/chk/bn_binds.sv`` binds it to every
``bn_tile``, and ``rtl/bn_chk.f`` lists it, so it runs in the mesh, tile and
network testbenches. Working from the router's ports, it records every
response head that arrives on an input with the number of heads of its VC
still inside, and matches each head that leaves an output to the oldest
waiting head with the same header (route fields aside) at the front of an
input VC. A head that leaves without having arrived fails the run.

``a_rsp_wait`` bounds a head's wait at one router by what the composition
gives its remaining path: the router's own term B(r) for that input, output
and queue, plus, for each router still ahead on the route, the largest term
a router of that mesh can have (a vertical input with a full VC ahead and
the most senders to one output), plus L for each vertical hop still ahead.
At the last router of a route the bound is B(r) alone. The checker also
counts the heads whose wait passes their own router term, without failing
on them, because inside the mesh that term's condition is not discharged.

A head is judged only if no tile of the run was disturbed between its
arrival and its departure. A tile is disturbed in a cycle in which its
core, link or router domain is in reset, its router asks to sleep or is Off
or waking, a present neighbor sleeps, holds or has its link down, or an NI
link is not up. The checkers share the count of disturbed cycles through
the rule table (``bn_chk_count``), because each tile is a separate model,
and judge nothing before their router's first reset, so that a run from
random state starts clean. At the end of a run one checker prints the heads
judged, the largest wait, the largest wait of a head with no head ahead in
its VC, the largest wait as a share of its router term and the number of
heads over that term.

``TESTS=mesh_small scripts/run_tests.sh`` with ``JOBS=2`` ran all 104 runs
of the 2x2x4 mesh list with the checker, and all passed. The checker
judged 147,143 response heads, summed over the runs.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Measure
     - Cycles
     - Run
   * - Largest wait at one router
     - 143
     - ``random_fill``
   * - Largest wait with no head ahead in its VC
     - 103
     - ``random_fill``
   * - Largest wait as a share of its router term
     - 102%
     - ``sat_smoke``
   * - Heads over their router term
     - 2 heads, 1 cycle over each
     - ``random_fill`` (103 against 102) and ``sat_smoke`` (86 against 85)

Both heads over their term came from the target NI and left toward another
router (East and Up), where the term's receivers are routers and request
flits share the switch, and neither is a condition of the term. No head at
the last router of its route passed its term. ``tier_reset_0`` reaches its
term exactly (85 cycles). The ``tile_pair``, ``tile_pwr``, ``tile_rate``,
``tile_stack``, ``noc_elab`` and ``noc_elab_z4`` testbenches, which also
build tiles, pass with the checker (38 runs). The 4x4x4 mesh and
``noc_elab_full`` have not been run with it.

Response bound of one router
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A router's response bound is counted from the cycle a flit is on its input
link to the cycle it is on the output link, so the zero-load value is 3
(LT and S1, S2, output register). It holds under the conditions of the
router harness: every response receiver returns a credit within its credit
loop, a sender of an open response packet sends its next flit whenever it
holds the credit, and only responses use the switch.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Symbol
     - Meaning
     - Value
   * - D\ :sub:`i`
     - Depth of the flit's input VC
     - 5 horizontal and Local, 8 on Up and Down
   * - P
     - Length of the longest response packet, in flits
     - 1 to 9
   * - N
     - Inputs that can send responses to the output. A mesh output never
       takes a flit back out of its own input. The Local output takes
       flits from every input, Local included, because a tile can address
       its own slice.
     - At most 6 for a mesh output and 7 for Local. In the 2x2x2 mesh 3
       and 4.
   * - L\ :sub:`o`
     - Credit loop behind the output, from the grant that spends a credit to
       the first grant that can spend it again
     - 5 horizontal and Local, 8 on Up and Down, 6 at every formal receiver
   * - k
     - Heads of whole packets still ahead of the flit in its own input VC
     - 0 to D\ :sub:`i` - 1, and 0 when every packet has at least
       D\ :sub:`i` flits

The bound in cycles is

  B = 3 + (D\ :sub:`i` - 1) + (k + 1) x ((2N + 1) x (P + 1) + L\ :sub:`o`)

The flits ahead in the flit's own VC leave one a cycle. A head at the front
of its VC then waits for an output VC of the response class. The two
response VCs of the output may both be held, and at most 2N - 1 other
response VCs are granted one of them before the head, each at most once,
because the VC arbiter moves its priority past every winner. Each of these
2N + 1 packets sends up to P flits, one a cycle, and each hand-over can
leave the output idle for a cycle, because only one VC of an output is
allocated per cycle and a speculative switch grant to a head that lost its
VC sends nothing. The VC that is released may have to wait one credit loop
for a credit. Every head ahead of the flit in its own VC waits the same
way, which gives the factor k + 1.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Case
     - N
     - L\ :sub:`o`
     - B (cycles)
   * - 9-flit packets, horizontal input to a horizontal output
     - 6
     - 5
     - 142
   * - 9-flit packets, Up or Down input to Up or Down
     - 6
     - 8
     - 148
   * - 9-flit packets, Up or Down input to Local
     - 7
     - 5
     - 165
   * - Seven 1-flit packets ahead, Up or Down input to Local
     - 7
     - 5
     - 1,250
   * - 2x2x2 harness, 9-flit packets, Up input to Local
     - 4
     - 6
     - 106
   * - 2x2x2 harness, seven 1-flit packets ahead, Up input to Local
     - 4
     - 6
     - 778

The router harness checks the last value (``BOUND`` in ``bn_fv_router``).
Only the count of 2N - 1 other winners is proved by induction
(``router_turns_prove``, below). The rest is argued from the RTL, and one
step of it is not proved: that the owners of an output's two response VCs
send one flit a cycle between them while they hold flits and credits. The
proved switch bound gives 100 cycles per flit instead
(``alloc_switch_prove``), which also covers request traffic on the switch.

``router_turns_prove`` (``bn_fv_rsp_turns``) holds one ``bn_alloc`` with
every input free, routes that never turn back except on Local, and the
chosen response VC's head and route held from its first request for an
output VC until it is granted one, as its input port keeps them. It proves
that the grants of that output's response VCs to other input VCs during
the wait, plus the chosen VC's rank among those that can ask, never exceed
2N - 1, so no input VC wins twice ahead of a waiting head.
``router_turns_cover`` reaches a head granted after three such grants.

A 6-cycle bound failed in ``router_rsp_only_node0`` in step 21. ``abc
bmc3`` writes no trace there, and the split nets of the lean model do not
map back onto the design, so the task was run again with ``smtbmc`` and
Bitwuzla on the lean model without ``splitcells`` and ``splitnets``. It
fails in the same step (9 minutes), and its trace shows plain round-robin
contention for the Up output and no fault in the RTL:

* Cycle 3: the chosen 1-flit write response enters on North, VC RSP1, for
  node 5, and selects Up.
* Cycles 4 to 7: it asks Up for a response VC in every cycle and loses to
  the Local RSP1, East RSP0, East RSP1 and North RSP0 heads, in that
  order, each winning once. In cycles 4 and 5 both of Up's response VCs
  are free with credits, but one is allocated per cycle. In cycle 5 Up's
  switch goes to North RSP0, whose VC request lost, so Up sends nothing.
* Cycles 8 and 9: a 4-flit packet from North and a 2-flit packet from East
  hold both response VCs of Up, and Up's credits never fall below 2.
* Cycle 10: East's tail has left, the chosen head wins Up's RSP1, and
  North's switch request goes to North RSP0, which owns Up's RSP0. The head
  has not left by cycle 9, 6 cycles after it entered, so the bound fails
  in cycle 10 (step 21). It could leave in cycle 13 at the earliest.

Cover points
------------

Each cover point is an SVA ``cover property`` in ``dv/coverage``, bound only
in the coverage builds, or a count that a testbench prints.
``dv/coverage/cover_points.txt`` names the source of each, and ``make
coverage`` prints every count and fails on a point that is 0 or missing. The
named test is the one written to reach the point, but the count is summed
over every coverage run. The cover properties of the bound checkers are
judged the same way.

========  ===================================================  =======================================  ======
ID        Event                                                Test                                     Result
========  ===================================================  =======================================  ======
CP-AX-01  A same-ID read response arrives out of order and is  ni_init ``ni_init_basic``, mesh          Hit
          held                                                 ``random_fill``
CP-AX-02  AR or AW stalled with every slot of its kind in use  ni_init ``ni_init_full``                 Hit
CP-AX-03  NI-generated DECERR waits behind an older request    ni_init ``ni_init_errors``               Hit
          of its ID
CP-AX-04  W valid before its AW is accepted                    ni_init ``ni_init_backpressure``         Hit
CP-AX-05  Exclusive access completed OKAY                      ni_pair ``ni_pair_random_1``             Hit
CP-NI-01  Slice holds AWREADY until WVALID                     ni_tgt ``ni_tgt_aw_after_w_1``           Hit
CP-NI-02  Release of an ID's only slot in the cycle the same   ni_init                                  Hit
          ID allocates (count printed by ``tb_ni_init``)       ``ni_init_same_id_alloc_release``
CP-NI-03  An ID released in two consecutive cycles (count      ni_init ``ni_init_release_pick``         Hit
          printed by ``tb_ni_init``)
CP-LK-01  A VC's credit count reaches zero and recovers        router ``router_saturated``              Hit
CP-LK-02  A downstream VC holds one packet's tail and the      router ``router_stream``                 Hit
          next packet's head
CP-LK-03  Poisoned tail on a write request and on a read       vlink ``reset_low``, mesh_small          Hit
          response                                             ``tier_reset_1``
CP-LK-04  Bring-up with flits still in the receiver's VCs      vlink ``reset_half``                     Hit
CP-LK-05  Vertical FIFO at 6 entries as the sender sees it,    vlink ``reset_skew_high``                Hit
          the largest occupancy the link pair proofs find
          (section FIFO occupancy)
CP-RT-01  Adaptive selection takes a port other than the pick  router ``router_balanced_buffer``        Hit
CP-RT-02  A selection tie resolved to the pick                 router ``router_balanced_buffer``        Hit
CP-RS-01  AXI request presented in the first cycle after       mesh_small ``tier_reset_0``, ni_pair     Hit
          reset                                                ``ni_pair_reset``
CP-RS-02  Stale response discarded                             mesh_small ``reset_stale_read_src``      Hit
CP-RS-03  Poisoned response with the current epoch answered    ni_init ``ni_init_poison``               Hit
          SLVERR
CP-RS-04  Reset event seen by a tier already in recovery       recover ``recover_stack``                Hit
CP-C2     A 9-flit write waits behind saturated reads while    mesh ``write_behind_reads``              Hit
          the initiator's reorder buffer is full
========  ===================================================  =======================================  ======

The Result column is the last ``make coverage`` run that the README records
(Measured results, Test plan cover points).

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults over the ten units, drawn
by ``make mutants-draw`` as described in ``dv/mutants/README.rst``. Every row
is marked for CI, and ``make mutants-ci`` applies each fault to a copy of the
tree and runs the tests its row names. A row passes when its fault is
killed, or when it survives with status ``equivalent`` (proved by the Yosys
SAT miter in ``dv/mutants/eqy``) or ``waived`` with a reason.

=============  ===============================  ====================================  ===========================
Row            File                             Test                                  Status
=============  ===============================  ====================================  ===========================
M01            ``rtl/router/bn_inport.sv``      router ``router_stream``,             Killed
                                                ``router_balanced_buffer``
M03            ``rtl/router/bn_inport.sv``      router ``router_stream``,             Waived
                                                ``router_balanced_buffer``
M04, M05       ``rtl/router/bn_route.sv``       route ``route_balanced``              Killed
M06            ``rtl/router/bn_route.sv``       route ``route_balanced``,             Killed
                                                ``route_xyz``
M08, M26       ``rtl/router/bn_alloc.sv``       alloc ``alloc_random``                Killed
M37            ``rtl/router/bn_alloc_rr.sv``    alloc ``alloc_random``                Killed
M10, M11, M27  ``rtl/router/bn_xbar_out.sv``    router ``router_stream``              Killed
M14            ``rtl/vlink/bn_vlink_rx.sv``     vlink ``load_full``                   Waived
M15, M36       ``rtl/vlink/bn_vlink_ctrl.sv``   vlink ``load_full``                   Killed
M16, M17       ``rtl/ni/bn_ni_init_rd.sv``      ni_init ``ni_init_mix``               Killed
M18            ``rtl/ni/bn_ni_init_inject.sv``  ni_init ``ni_init_mix``               Killed
M20, M28       ``rtl/ni/bn_ni_tgt_req.sv``      ni_tgt ``ni_tgt_random_1``            Killed
M21            ``rtl/ni/bn_ni_tgt_rsp.sv``      ni_tgt ``ni_tgt_random_1``            Killed
M22            ``rtl/router/bn_inport.sv``      router ``router_stream``,             Killed
                                                ``router_balanced_cost``
M23, M25       ``rtl/router/bn_cost.sv``        router ``router_balanced_cost``       Killed
                                                (M23), cost
                                                ``cost_random_init_edge`` (M25)
M24            ``rtl/router/bn_cost.sv``        router ``router_balanced_cost``       Equivalent
                                                                                      (``dv/mutants/eqy/m24.ys``)
M29, M30, M35  ``rtl/pwr/bn_pwr.sv``            pwr ``pwr_sleep_wake``                Killed
M32, M33       ``rtl/csr/bn_csr.sv``            regs ``regs_access``                  Killed
M34            ``rtl/csr/bn_csr.sv``            regs ``regs_mode``                    Killed
=============  ===============================  ====================================  ===========================

The reasons for M03 and M14 are in the table's ``reason`` column, and the
README gives the result of the last ``make mutants-ci`` run (Measured
results, Mutants).

What is not verified
--------------------

* Sleep, power-off, wake, a link brought up again after a far reset, and the
  conventional and XYZ modes of the router are in no proof. The router and
  the whole mesh are proved only to shallow bounded depths.
* The 4x4x4 lines of ``dv/top/mesh/tests_full.txt`` and the other
  ``tests_full.txt`` lines are run by ``make test-full``, outside CI, and the
  Result columns above say which of them were run on the present RTL.
* The 4x4x4 mesh is not built for coverage.
* The Known Issues give every missed target and weakness with its reason.
