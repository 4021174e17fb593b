# Bastnasite-NoC

Bastnasite-NoC is a 64-node network-on-chip for a stack of four identical hybrid-bonded dies. Each die is a tier of 4x4 tiles, and the four tiers form a 4x4x4 mesh. Every tile has a seven-port wormhole router with 256-bit flits, an AXI4 subordinate port for the tile's initiator and an AXI4 manager port toward its SRAM slice. The RTL is hand-written SystemVerilog.

```
            bn_noc
  +---------------------------+
  | tier 3  bn_tier (z = 3)   |
  +------------+--------------+
               | bond: 16 vertical links each way + tier status
  +------------+--------------+
  | tier 2  bn_tier (z = 2)   |
  +------------+--------------+
               |
  +------------+--------------+
  | tier 1  bn_tier (z = 1)   |
  +------------+--------------+
               |
  +------------+--------------+
  | tier 0  bn_tier (z = 0)   |
  +---------------------------+

  bn_tier: 4x4 bn_tile, register block, reset sequencer, recovery controller

  bn_tile:            bond up
                         |
                    bn_vlink (Up)
                         |
        W -------- bn_router -------- E       N and S likewise
                   |  Local  |
             bn_ni_init   bn_ni_tgt
                |             |
         AXI4 initiator    AXI4 SRAM slice
                         |
                    bn_vlink (Down)
                         |
                     bond down
```

## Features

- 64 nodes in a 4x4x4 mesh, one tier per die, with mesh dimensions as parameters (2x2x2 and 2x2x4 are built and tested).
- Seven-port wormhole routers with 256-bit flits, a three-stage pipeline (link traversal, allocation, crossbar) and lookahead routing.
- Two message classes with two VCs each. Write requests use REQ0 and a fixed path, read requests REQ1, and responses RSP0 or RSP1. Input buffers hold 5 flits per VC on horizontal and Local ports and 8 on vertical ports.
- Plane-balanced odd-even routing by default, with conventional odd-even and XYZ routing and buffer-level selection as run-time modes changed at quiescence. The route function gives maximal admissible sets and a fixed pick, checked exhaustively against an independent search model.
- Cost-to-go network: each router keeps a 64-entry table of its decayed routed-flit count plus the least legal neighbor cost, exchanges one entry per cycle with its six neighbors beside each link, and steers adaptive packets toward the cheapest minimal axis (cost selection).
- Separable input-first VC and switch allocation with one cycle of speculation and round robin at both levels.
- Mesochronous vertical links with a sender-side crossing FIFO, gray-coded pointers and credit counts, staged link reset and link bring-up at any clock phase.
- AXI4 initiator NI with 32 read and 32 write slots reserved before issue, per-ID response order, DECERR for unmapped addresses and SLVERR for bursts over 8 beats.
- AXI4 target NI toward the SRAM slice with independent AW and W channels, in-order context queues and slice errors passed through per beat.
- Network-wide recovery after any tier reset: injection is held everywhere, and aborted transactions are answered SLVERR only once the network is quiet, so a failed write never lands after its response.
- Router clock gating after 16 idle cycles (GATE_THRESHOLD), with flits, cost entries and credits enabling their own capture, fine-grained clock gates on every input VC, slot table, storage array, pipeline and output register and allocator group, and vertical link data paths stopped with their router.
- One APB4 register block per tier with the routing and selection mode, cost and power settings, an injection hold, tier status and per-router counters. A mode write is accepted only when every tier is held and idle. A tier that leaves power-on reset alone takes the routing mode of the running tiers and returns to cost selection until `MODE` is written again.
- Storage, clock gates, synchronizers and isolation clamps behind wrappers, with ASAP7 register-file macros for arrays over 4,096 bits.
- Router power-off after OFF_THRESHOLD idle cycles through a four-phase sleep and hold handshake with every neighbor and both NIs, isolation, and a four-phase request to the tile power controller. Only the routers on a packet's path wake.

Known failures and open items are listed in doc/known_issues.rst.

## Measured results

Figures are in cycles of the tier clock unless stated. Each names the make target and test that measured it.

| Measure | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| Horizontal hop, zero load | 3 or fewer | 3 per hop over three hops in x and in y on the 4x4x4 mesh, in each of the five routing and selection modes | `make test`, mesh/latency_modes |
| Vertical hop, zero load | 6 or fewer | 5 per hop over three hops in z and no single hop over 5 on the 4x4x4 mesh in each of the five routing and selection modes, at phase 0 and at half a cycle, and on the 2x2x4 mesh at phase 0, half a cycle and swept phases. Under drift on the 2x2x4 mesh the longest single hop is 6 (2 in the link at fixed phase, 3 under drift or with skewed bond bits) | `make test`, mesh/latency_modes, mesh_small/latency_modes, latency_modes_half, latency_modes_sweep, latency_modes_drift; `make test-full`, mesh/latency_modes_half; vlink/phase_0 to phase_lag, drift_forward and drift_back; 5 per hop Up and Down at six bond phases, timed at the tile ports, in tile_rate/hop_phase_* |
| NI latency, each way | 4 or fewer | 2 to 3 in every mode | `make test`, mesh/latency_modes, ni_init/ni_init_latency |
| Horizontal credit loop | 5 (plan) | 5, one VC streams at full rate | `make test`, router/router_stream |
| Vertical credit loop | 8 (plan) | 8 at every fixed phase, exact alignment included, and one VC streams 2,999 flits in 2,999 cycles; 9 while fast drift crosses exact alignment | `make test`, vlink/loop_lead, loop_quarter, loop_half, loop_three_quarters, loop_lag, loop_0, loop_drift; at the tile ports every bond carries 600 flits of one VC in 600 cycles at six phases (tile_rate/stream_phase_*) |
| Route function | every state legal, maximal, never empty | 11,260 balanced, 11,236 conventional and 8,128 XYZ states match the model; no dependency cycle in any mode | `make test`, route/* |
| Tile synthesis, ASAP7 slow corner, 400 MHz | 400 MHz | met on the flat tile before placement, worst +5.5 ps on the read of a bond entry from the far read pointer (`down_bwd_i` to `down_fwd_o`), +730.6 ps between registers. The isolation copies of `bn_pwr`, each over at most 10 clamps of a horizontal link or 20 of another, reach the link outputs with +158.4 ps. Every link and bond output leaves a flop or a clamp after a flop. Tier logic timed with tile timing models: +1.1 ps on the same bond entry read. Timed alone against the port budgets, `bn_inport` (-69.9 ps), `bn_alloc` (-61.1 ps) and `bn_vlink` (-57.8 ps) miss before placement (syn/README.rst) | `make synth` |
| Tile size | about 60,000 cells (plan) | 256,954 cells, 38,231 flops, 199 clock gates, 63 register-file macros | `make synth` |
| Mesh size | | 16,479,120 cells, 2,452,216 flops, 4,032 macros (64 tile netlists linked under the tier and stack logic; the mesh is counted, the tile is timed, and the tier logic is timed with tile timing models) | `make synth` |
| Unit layout, ASAP7, 400 MHz | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | on the present RTL and tables `bn_route` (+121.8 ps), `bn_pwr` (+12.3 ps) and `bn_csr` (+22.1 ps) pass. `bn_inport` misses hold at BC by 5.0 ps (with port buffers on its outputs it met hold and missed setup by 0.2 ps), `bn_alloc` setup by 22.3 ps, `bn_vlink` by 58.2 ps, `bn_inport_vert` by 69.6 ps and `bn_inport_local` by 143.1 ps, each routed with no DRC violation (`bn_alloc`, `bn_csr` and `bn_inport_local` laid out under the previous tables and timed under the present ones). `bn_ni_tgt` was laid out and timed under earlier tables (-31.7 ps, -3.0 ps hold). `bn_xbar_out` and `bn_cost` have no layout of the present RTL, and `bn_ni_init` was stopped twice by the out-of-memory killer (syn/README.rst) | `make pnr`, `make pnr PNR_RETIME=1` |
| Gate-level tile from X | passes one test, every control output known after reset | passes: every control output 0 or 1 from the first cycle after reset; a 4-beat write, its read-back, a DECERR read, and a read after the router clock gate, which closed 78 cycles after the last transfer. Run on the flat tile netlist of `make synth` | `make gate` |
| Saturation, uniform traffic, balanced mode with cost selection | 0.30 flits/cycle/node or more at 4x4x4 | 0.300 or more: the 0.30 step of mesh/sat_uniform_target carries its load. The full sweep gave 0.483 and 0.485 on two seeds (0.653 on the 2x2x4 mesh), but it has not been run on the present RTL | `make test`, mesh/sat_uniform_target; `SAT_SPLIT=1 SAT_MODES=balanced/cost make saturation` with `TESTS="mesh/sat_uniform mesh/sat_uniform_seed91"` |
| Saturation against conventional mode with buffer-level selection, 4x4x4 | printed per pattern, a loss listed | uniform 0.483 and 0.485 against 0.551 and 0.550, transpose 0.221 and 0.221 against 0.228 and 0.228, hotspot 0.309 and 0.345 against 0.376 and 0.348 (two seeds each), a loss on every pattern (doc/known_issues.rst). Not run on the present RTL | `SAT_SPLIT=1 make saturation` (mesh/sat_*, steps 0.35 to 0.68, 0.15 to 0.36 and 0.22 to 0.45) |
| Routing against selection, 4x4x4 | not a requirement | uniform: balanced routing 0.483/0.485 with cost selection and 0.546/0.541 with buffer-level selection, conventional routing 0.551/0.550 with buffer-level and 0.500/0.501 with cost selection, XYZ 0.638/0.640; transpose: adaptive modes 0.211 to 0.229, XYZ above 0.360; hotspot 0.302 to 0.376, with the order changing between seeds. Not run on the present RTL | `SAT_SPLIT=1 make saturation` |
| Routing against selection, 2x2x4 | not a requirement | uniform: balanced routing 0.655 with cost selection and 0.702 with buffer-level selection, conventional routing 0.671 with buffer-level selection (hotspot 0.615, 0.649 and 0.661; transpose within 0.005); the count sits at the clamp in 90% of router cycles near saturation. Not run on the present RTL | `make saturation` binary (mesh_small sat_* arguments with shorter steps, doc/verification.rst) |
| Cost convergence, idle network | 64 x diameter (576 at 4x4x4) | 125 cycles on the 4x4x4 mesh, 41 on the 2x2x4 mesh, after a hotspot burst | `make test`, mesh/cost_convergence and mesh_small/cost_convergence |
| Cost saturation under hotspot load, clamp 255 | tables reach 254, then recover within 64 x diameter | 254 reached, recovered in 68 cycles on the 4x4x4 mesh (20 on the 2x2x4 mesh) | `make test`, mesh/cost_saturation |
| Router flop-cycles under enable, 5% load | 15% or less | 13.23% (871,582,724 of 6,589,440,000 router flop-cycles, with 20,574 of 20,592 router flops behind clock gates; 54.81% for the whole tile with both NIs), 20,000 cycles of the 2x2x4 mesh at 0.050 flits/cycle/node offered. The output VC state runs on the ungated router clock, and the input ports and output stage open their gates on their own flops | `make enable-count` |
| Tile power, slow corner, 5% load | reported | 80.3 mW for one tile (65.6 mW of it in the register-file macros), from the synthesized netlist with 5,371 pins annotated from the VCD of the `make enable-count` load run | `make power` |
| Wake penalty from clock-gated, first flit | 10 or fewer | 0 (an AXI read takes 18 cycles to a clock-gated and to an active tile; every path of the 2x2x4 mesh the same gated or awake) | `make test`, tile_pwr/tile_gate and mesh_small/pwr_wake_gated |
| Wake from Off | reported, not targeted | 31 cycles for a read to the tile's own slice with a controller that answers in one cycle, 18 to an active tile; the 4x4x4 whole-mesh power-off run (`make test-full`, mesh/pwr_wake_off) has not been run on the present RTL | `make test`, tile_pwr/tile_off_fast |
| Every router and vertical link gated after 2,000 idle cycles | all | all 64 routers and every vertical link of the 4x4x4 mesh, the last router gated 243 cycles after the last transaction (all 16 on the 2x2x4 mesh) | `make test`, mesh/pwr_idle_gate and mesh_small/pwr_idle_gate |
| 64 initiators, random AXI4 mixes with errors, resets and slot fill | every transaction once, in AXI ID order | 64 of 64 initiators filled their 32 read and 32 write slots; full-network reset, the reset of each tier alone and power-on from the first cycle pass | `make test`, mesh/random_fill, full_reset, tier_reset_0 to 3, poweron_first_access, poweron_first_access_all, reset_first_por_all |
| Requests in the first open cycle after reset pins released at swept offsets | every one answered OKAY | every request taken in a first open cycle answered OKAY with its data, at every release point of the twelve 2x2x4 `reset_skew` runs and the three 4x4x4 runs; every reset pin of every tier is also released alone in mid-traffic (mesh_small/reset_alone_rst_* and reset_alone_por_*). Every AXI valid and ready of every node is 0 in every cycle of a link or core reset, first cycle included, the core reset follows the link reset by exactly 8 cycles for `rst_n` and `por_n`, the bond status flags read their reset values, and the bond pointers and credit counts take at most one step at the first edge of the link reset and then hold or clear (mesh_small/rst_ports_*, tile_pwr/tile_reset_ports). The ports close and open at the edges that the testbench's reset pin model gives from the Reset inputs table for every fall and release, pairs of falls included, and a request is taken in the first cycle after every reset and answered OKAY unless the tier's next reset drops it (mesh_small/reset_pulse_*, reset_pin_ports*, mesh/reset_pulse_por_3_phase) | `make test`, mesh_small/reset_skew_*, reset_alone_*, rst_ports_*, reset_pulse_*, reset_pin_ports*, mesh/reset_skew_*, mesh/reset_pulse_por_3_phase, tile_pwr/tile_*_ports |
| APB transfers across one tier's reset | PSLVERR with 0 and no effect from the 4th edge after the fall to the opening edge, register rules and reset values from the first open cycle | no error in 1,015 transfers judged closed and 484 judged open over 80 pulses of `rst_n` and `por_n`, with transfers at every edge 0 to 25 after the fall and one in the first open cycle of every reset; the APB read in the link-reset lead and the write in the first open cycle of `reset_first_*` pass | `make test`, mesh_small/reset_pulse_apb_rst_1, reset_pulse_apb_por_0, reset_first_* |
| Router power-off, idle mesh | every router reaches Off | every router of the 2x2x4 mesh reaches Off after traffic ends (OFF_THRESHOLD 800); one read wakes only the routers on its path (7, 8 and 5 for three reads at 2x2x4); the 4x4x4 run (`make test-full`, mesh/pwr_off_path) has not been run on the present RTL | `make test`, mesh_small/pwr_random_off, pwr_off_path |
| Line and branch coverage of rtl/ (bound checkers left out) | 90% each | 99.0% of lines (959 of 969) and 99.2% of branches (635 of 640) over the unit testbenches and the 2x2x4 mesh (249 runs merged). `make coverage` runs outside CI and has not been run on the present RTL | `make coverage` |
| Test plan cover points | every one hit | 20 of 20 hit, in the same `make coverage` run. CP-LK-05 asks for 6 entries in the vertical crossing FIFO, the largest the bounded link pair proofs find, and is hit once. Every cover property of the bound checkers is hit | `make coverage` |
| Mutants | 30 over ten units | 30 rows over the ten units: 27 killed, 1 proved equivalent (M24), 2 waived (M03, M14). All 30 run in CI | `make mutants-ci` (`scripts/mutants_run.sh --ci` with `MUTANTS` set for the rerun) |
| Formal proofs | credit conservation, no loss or duplication and a response progress bound on a 2x2x2 mesh | Proved by induction, every cycle after reset: the input port in its three tile forms (slot accounting, credits, no loss, duplication, reordering or interleaving within a VC), the vertical input's return of its whole depth after reset (`inport_vert_return_prove`), the S2 read of the granted flit with flop and register-file storage (`inport_*_read_prove`, `ram_*_prove`), the allocator (one-hot grants, class isolation, a response VC granted an output VC within 14 cycles, the switch within 100 cycles, and at most 2N - 1 other response VCs granted an output ahead of a waiting head, `router_turns_prove`), the route function, the output stage (`xbar_out_prove`), the target NI's sending of an open response packet whenever it holds the credit (`ni_tgt_prove`), and the vertical link pair's conservation and FIFO bound at phase 0 and half a cycle. Per link and VC, conservation and no loss follow where the unit proofs discharge each other's assumptions (Verification Plan, section Composition of the proofs). The response bound is derived, not proved whole: per router 3 + (D - 1) + (k + 1)((2N + 1)(P + 1) + L) cycles, 142 to 165 for 9-flit packets at 4x4x4 and 778 in the 2x2x2 harness; composed over the longest 2x2x2 path to 1,940 cycles under conditions that no proof discharges inside the mesh. Bounded only: `chosen_progress` to 14 steps (cycle 6) at any node and 22 steps (cycle 10) at node 0, where no flit can wait the bound; the link pair's packet rules and 9-cycle bound to 64 steps (cycle 31); the whole mesh to 17 steps (cycle 8), not run on the present RTL (doc/known_issues.rst). `make formal` holds 34 proofs | `make formal`, `make formal-full` |
| Response wait at one router, simulation | not a requirement; the simulation twin of the composed response bound | `bn_rsp_wait_chk` in every tile: a head whose wait had no request crossing its router stays within the remaining-path bound, plus the cycles in which its output waited for late flits of an upstream sender, in every run. 2x2x4 list: 63,663 heads judged, largest wait 139 cycles (140% of its own router term, 4 heads over it, all with requests crossing). 4x4x4 list: 189,862 heads, largest wait 311 cycles (278% of its term, 338 heads over it), and 5 heads over the remaining-path bound, all while requests crossed the router, which the term leaves out | `make test`, mesh_small and mesh lists |
| Ordering protocol models | no error | 345,437 states (message model), no error | `make model` |
| Power handshake model | no error | 1,311,147 states, no error; all 14 fault variants caught | `make model` |
| CI run time, 2 cores | aim of 30 minutes, 75 minutes on two cores, and 120 minutes at most for a CI run | not measured on two cores on the present tree. A `.ci/run` of the present tree on a clean clone with an empty HOME, on the 8-core machine with nothing beside it, passed in 16 min 51 s: 352 test runs passed and 1 known failing, 30 mutants, 34 proofs, lint and elab; 5.0 GB in the largest process | `.ci/run` under `/usr/bin/time -v`; `make ci` |

The 4x4x4 figures are from the build that `make test` makes, with the tile built once as a library and linked into every node.

## Using it

You need Verilator 5.052, Yosys with read_slang, slang, Verible, SymbiYosys, Yices and ccache on PATH. The test command is:

```
make ci
```

It runs five steps side by side: `make test` (every unit and top-level test on fixed seeds with assertions on, ending in a line `N passed, N failed`), `make mutants-ci` (the 30 rows of dv/mutants/mutants.tsv), `make formal`, `make lint` (Verilator -Wall and slang on the tile, tier and mesh builds and on the flat layout wrappers in syn/flat) and `make elab` (Yosys reads the design, and the tile again with its hierarchy kept, and fails on any latch outside the clock gate, combinational loop, undriven or multiply driven net). The formal target runs the SymbiYosys proofs of dv/formal/proofs.txt: the unit proofs by induction (input buffers in their three forms, allocator, route function, output stage and the vertical link pair at two phases), and bounded proofs of credit conservation, no loss or duplication, class isolation and response progress on one router placed at any node of the 2x2x2 mesh and of the link pair's packet rules. It needs sby, yosys-smtbmc, yosys-abc, yices-smt2 and bitwuzla on PATH. Tests in dv/known_failing.txt are run and reported but do not fail the target. CI calls `make ci` through `.ci/run`, which installs the packages it needs first and stops if a tool is missing.

`make elab` also checks two rules at the unit ports (scripts/elab_rules.tcl), because the unit budgets and the link split in syn/README.rst rely on them. Every output bit of a horizontal link or of the bond, at `bn_vlink` and at `bn_tile`, must leave a flop or an isolation clamp (`bn_iso_clamp`, also inside `bn_link_iso`) after a flop. The one exception is the entry of the vertical link's crossing FIFO, which the far tier's read pointer selects across the bond in the same cycle. No reset input (`rst_n`, `rst_link_n`, `router_rst_n_i`, `por_n` and any input named `*rst*_n` or `*rst*_n_i`) may reach an output of `bn_vlink`, `bn_alloc`, `bn_inport`, `bn_xbar_out`, `bn_ni_init`, `bn_ni_tgt`, `bn_pwr`, `bn_cost`, `bn_route`, `bn_csr` or `bn_tile` without passing a flop. A third rule holds in `bn_tier`: each reset pin (`por_n`, `rst_n`) reaches only the D input of the first flop of a reset synchronizer, and that flop drives only the second. Each instance of a unit is flattened down to its RAM and clock-gate wrappers, which end a path like a flop, and split into single-bit cells, and Yosys follows the combinational cones from the outputs and the resets. Every violation is printed with its unit, instance, output bits and the source lines of the logic on the way, followed by a count per rule, and the step fails on any violation.

CI does not run `make coverage`, so that `.ci/run` fits a two-core machine. Run it yourself before a release and after you change the RTL or a test list. It builds the unit testbenches and the 2x2x4 mesh with Verilator's line and cover-property counters, runs their tests, and fails if the line or branch coverage of the RTL under rtl/ (the bound checkers left out) is under 90% or a cover point of the test plan is never hit. Exclusions and their reasons are in dv/coverage/exclusions.txt. `make test-coverage` runs `make test` and `make coverage` as one run, so that the unit and 2x2x4 mesh builds serve both. The coverage figures in the results table name the run they come from.

The parallel jobs follow the core count (`nproc`) and the free memory, whichever allows fewer: one job per core and per 2 GB of available memory. `JOBS` builds and `JOBS` test runs go at a time, and in `make ci` the mutants and the proofs get a third of the jobs each. Builds, lint and elab run at a lower priority than the test runs and proofs, whose time limits are in wall time. Every build compiles through ccache, with its cache in `build/ccache`, so a mutant's build takes the objects of every compile unit that its fault leaves unchanged from the test step or an earlier mutant. Set `OBJCACHE=` on the make command line to compile without it. The test runner holds `/tmp/bn_mesh444.lock` while it builds the 4x4x4 mesh or `noc_elab_full`, so that only one of these builds runs on a machine at a time, and the `built` line of each says how long it waited for the lock. The mesh testbenches and the `noc_elab` testbenches verilate `bn_tile` once as a library for all their nodes, and a run builds one library for all the testbenches whose `tile.f` lists the same sources. `noc_elab_full` lists the same tile sources as the 4x4x4 mesh and `noc_elab_z4` the same as the 2x2x4 mesh, the saturation monitor included, so they link the libraries of the mesh builds. `noc_elab` (2x2x2) and `noc_elab_z4` (2x2x4) build one testbench at two sizes, set by the `MESH_Z` parameter of `tb_noc_elab`. `noc_elab`, `noc_elab_z4`, `noc_elab_full` and `tile_rate` run briefly and are compiled at -O0. The other testbenches compile the RTL at -O1 and their own modules at -O0. The CI run time is in the results table, and the Verification Plan (section CI run time) says how it is measured.

Other targets, outside CI:

| Target | What it does |
| --- | --- |
| `make coverage` | Line, branch and cover-point coverage of the unit testbenches and the 2x2x4 mesh, judged against 90% and the test plan's cover points |
| `make test-coverage` | `make test` and `make coverage` in one run, with the unit and 2x2x4 mesh builds shared |
| `make test-full` | Adds the longer 4x4x4 runs, the 4x4x4 power runs and the other slow lists (dv/**/tests_full.txt) |
| `make synth` | Synthesizes the tile for ASAP7 and times it with OpenSTA, times the tier logic with the tiles as timing models, writes the unit port budgets, then counts the mesh as 64 tiles |
| `make pnr` | Stock OpenROAD flow on each unit of the tile at full size, smallest first, from syn/config.mk and syn/bn_tile.sdc (the tile is too large to lay out whole), with one table of results; `UNITS=bn_alloc` lays out one unit |
| `make gate` | Gate-level run of the synthesized tile from X in Icarus: every control output known after reset, then AXI traffic through the tile (run `make synth` first) |
| `make model` | Murphi models of the ordering protocol and the power handshake (installs rumur) |
| `make enable-count` | Router flop-cycles under enable at 5% load, from the synthesized tile's clock-gate domains and a mesh run |
| `make power` | OpenSTA power of one tile from the 5% load run's VCD, synthesizing the tile first if `make synth` has not |
| `make saturation` | Open-loop load sweeps over the uniform, transpose and hotspot patterns in balanced and conventional routing, each with cost and with buffer-level selection, and in XYZ, on the 4x4x4 mesh (dv/top/mesh/tests_sat.txt) and the 2x2x4 mesh (`TESTS=mesh_small`). It prints one table of the results and two from a monitor in every router: rank age, the share of heads with a choice, the routed-flit count against the clamp and the cost values, and link use per plane and axis. It prints the saturation load with one row per routing function and selection, one column per pattern and the spread between the two seeds, and fails on a missing or unparsed row. `SAT_SPLIT=1` runs each mode in a process of its own (`JOBS` at a time), `SAT_MODES` picks modes (`balanced/cost,conventional/buffer`), and `SAT_BUILD=0` uses the testbench already built |
| `make mutants` | Runs every row of the mutant table |
| `make formal-full` | The longer proofs of dv/formal/proofs_full.txt: the FIFO occupancy at more phases, the link pair with a late bond, the router at node 0 to 18 and 22 steps and the whole 2x2x2 mesh. Measured per proof on a loaded machine: FIFO occupancy tasks and their cover 145 to 239 s each; the router at node 0 with responses only 18 minutes on the present RTL; the mesh runs 17 steps with smtbmc and Yices. |

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | The RTL, with file lists rtl/bn_tile.f, rtl/bn_tier.f and rtl/bn_noc.f, and rtl/bn_chk.f for the bound checkers |
| rtl/chk/ | Bound checker modules with concurrent assertions (simulation only) |
| dv/ | Testbenches: dv/unit per unit, dv/top for the mesh, dv/common for the device models and checkers they share, dv/model for the reference models, dv/formal for the SymbiYosys harnesses, dv/gate for the gate-level tile test, dv/coverage for the coverage binds, cover points and exclusions, dv/mutants for the mutant table |
| doc/ | interface.rst (the specification), design.rst, design_review.rst, verification.rst, known_issues.rst, protocol_models.rst |
| include/ | bn_noc_regs.h, the register map for software |
| syn/ | Synthesis, layout and gate-level scripts, the configuration and constraints, and flat-port unit wrappers for layout |
| scripts/ | Test runner, lint, elab, formal, mutant and model scripts |

## Known issues

doc/known_issues.rst lists every feature not yet built, every missed target and every known failing test, with a reason each.
