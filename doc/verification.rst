Verification Plan
=================

Every test is written from the Interface Specification by someone who has
not read the RTL, and expected values come from the transaction-level
reference model (``dv/model/bn_ref_pkg.sv``), the routing model written from
the rules (``dv/model/bn_route_model_pkg.sv``), or the testbench's own
scoreboard, never from the design. Only the hardest units have a testbench of
their own. Everything else is checked at the top level.

Running the tests
-----------------

Each testbench has its own folder with ``tb.f``, a top module ``tb_<name>``
and ``tests.txt``, one run per line. ``make test`` runs every line with
Verilator and assertions on, on fixed seeds. A run ends with exactly one
``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>`` line, and a cycle
watchdog fails a run that hangs. Tests listed in ``dv/known_failing.txt`` are
run and reported but do not fail the target, and each of them is also in the
known-issues list.

A run that ends in ``+verilator+rand+reset+2 +verilator+seed+<n>`` starts
from random initial state: every flop and memory holds a random value until
reset, so a reset value that is missing or wrong shows up as a wrong result.
These runs are the ``cost`` runs ``cost_random_init`` and
``cost_random_init_edge``, the ``vlink`` runs ``random_init`` and
``reset_random_init``, the ``ni_tgt`` runs ``ni_tgt_reset`` and
``ni_tgt_reset_early``, and the ``ni_pair`` runs ``ni_pair_reset`` and
``ni_pair_reset_early``. At the top level they are the ``mesh_small`` runs
``rinit_random_errors`` (random traffic with slice errors),
``rinit_phase`` (tiers at fixed and drifting phase offsets) and
``rinit_poweron_first`` (an access in the first cycle after power-on), and
the ``mesh`` run ``rinit_random_errors`` in ``tests_full.txt``. Every other
run starts with every flop at zero.

In the mesh runs the reset synchronizers and the reset sequencer also start
random, so a bound checker would judge random state in the first cycles.
These runs therefore pass ``+assert_after_por=1``, and the testbench then
turns every assertion off at time 0, when ``por_n`` falls, and back on after
11 rising edges of every tier clock. The count is two synchronizer stages,
the ``RST_LEAD`` cycles (8) by which the core reset follows the link reset,
and one edge for the core flops to take their reset values. The power-on
pulse is 10 cycles long, but the sequencer holds the core reset for
``RST_LEAD`` cycles on its own, so every tier is still in reset when the
assertions come back on. The route legality monitor reports through an
immediate assertion for the same reason. The ``+verilator+error+limit`` option is never used, so the first assertion that
fails after that point stops the run and fails it.

``make model`` runs the Murphi protocol models outside CI (see the Protocol
Models document).

Builds and CI
-------------

``make test`` verilates each testbench with ``--cc --exe --main`` and
compiles it with ``make -j`` at ``-O1``, with ``-O0`` for constructors,
initial code and the testbench's own modules. Verilator inlines the mesh
scenarios into one coroutine (137,000 lines at 2x2x4), which takes about
10 minutes to compile at ``-O1`` and 54 seconds at ``-O0``.

The runner builds ``JOBS`` testbenches at a time, largest first, and runs
``JOBS`` tests at a time, each as soon as its testbench is built. ``JOBS``
is the number of cores (``nproc``) unless you set it. The builds run at
``nice`` 10, below the runs, because a run's time limit (600 seconds,
``TEST_TIMEOUT``) is in wall time. The generated C++ is grouped into a few
large compile units (6 for a top-level testbench, 16 for the 4x4x4 mesh),
because every unit reads the whole model header first. A build that fails
or is killed leaves no ``sim``, and each of its runs then fails with
``testbench did not build``. Each ``built`` and each result line gives the
wall time and the CPU time of its processes.

Two parts of a build are made once and copied:

- The Verilator runtime objects (``verilated.o`` and the others that the
  generated makefile lists as global) are the same in every build with the
  same compile commands. The first build compiles them into
  ``build/runtime``, keyed by those commands and the Verilator and compiler
  versions, and later builds copy them.
- Where every fast compile unit is a testbench unit, which reads the plain
  header, no unit reads the fast precompiled header. The runner then writes
  an empty file in its place instead of compiling it, because make lists it
  as a prerequisite of those units. This is the case for most unit
  testbenches.

``mesh`` and ``noc_elab_full`` take several GB each to build, so the runner
holds ``/tmp/bn_mesh444.lock`` (or the file named by
``MESH_LOCK``) while it builds any of them, and only one of them builds at
a time on a machine. They build one after another in a lane of their own,
beside the ``JOBS`` build slots, so that none holds a slot while it waits.
They are the longest chain, so they run at ``nice`` 5, above the other
builds. You can rebuild the 4x4x4 mesh alone with::

   TESTS=mesh make test

``make ci`` runs five steps side by side and prints when each starts and
ends: ``test``, ``mutants-ci``, ``formal``, ``lint`` and ``elab``. The
mutants and the proofs get a third of the jobs each, rounded up
(``MUTANT_JOBS`` and ``FORMAL_JOBS``), and lint and elab run at ``nice`` 10
because they have no time limit. In ``make ci`` the mutant runner skips its
own baseline build (``--no-baseline``). The test step runs the same tests
on the same tree and fails ``make ci`` if one of them fails, so the runner
takes every test as passing without the fault except one listed in
``dv/known_failing.txt``. ``make mutants-ci`` and ``make mutants`` on their
own still build and run the baseline.

``make ci`` does not run ``make coverage``. The counters add a quarter to
nearly a half to the CPU time of the builds and runs they reach (``ni_init``
in the Coverage section, and ``router`` with 110 s against 76 s for its
build and ten runs under ``/usr/bin/time``, ``TESTS=router`` with and
without ``COVERAGE=1``), and on two cores that time decides whether a CI
run ends within its limit. Run
``make coverage``, or ``make test-coverage`` for both targets in one run,
before a release and after a change to the RTL or a test list.

``JOBS`` is the number of cores or one job per 2 GB of ``MemAvailable``,
whichever is lower, so that a machine shared with a layout run does not
run out of memory. Every compile goes through ccache (``OBJCACHE``), with
the cache in ``build/ccache``. Verilator writes the same C++ for every
module that a fault does not touch, so a mutant's build takes most of its
objects from the cache, filled by the test step's build of the same
testbench or by an earlier mutant. On the router testbench a mutant's
build took 33 s of CPU time with the cache warm against 70 s without it,
with 10 of its 13 compiles taken from the cache (``MUTANTS=M10 make
mutants-ci`` after ``TESTS=router/router_stream make test``, under
``/usr/bin/time``, build and run together). The runner stops at once
if ``OBJCACHE`` names a program that is not on ``PATH``.

Note that Verilator's hierarchical blocks (``hier_block``) are not used.
With the installed Verilator the top level elaborates the block again
instead of linking the block's library, so a hierarchical 4x4x4 build
emitted 831 MB of C++ without saving any work. The mesh builds make the
same split by hand instead (see the Mesh section).

CI run time
~~~~~~~~~~~

``.ci/run`` was timed on a clean clone with an empty ``HOME`` and
``CI=true``, under ``/usr/bin/time -v``. The two-core runs were pinned to
two cores of the shared 8-core development machine (``taskset -c 6,7``),
while other work loaded the other six cores and shared the memory and
disk, so their times are upper bounds. The last run took the shared
``/tmp/bn_mesh444.lock`` and never waited for it. The earlier two-core runs
had a ``MESH_LOCK`` of their own.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Tree
     - Cores
     - Wall time
     - Result
   * - Before the shared builds (``make -j6``, ``JOBS=4``)
     - 8
     - 27 min 1 s
     - Passed: 261 test runs (260 passed, 1 known failing), 30 mutant
       rows, 233 coverage runs and six proofs, with 4.0 GB peak in one
       process. The longest builds were ``noc_elab`` (1,511 s),
       ``noc_elab_full`` (1,371 s) and the 4x4x4 mesh (1,056 s).
   * - Before the shared builds
     - 2
     - Stopped after 26 min 40 s
     - Three proofs ran past their 1,200 s limit at 20 minutes and failed.
       About 90 processes ran at once and held 7.4 GB between them, still
       rising, when the run was stopped. Lint and elab had passed, 50 of
       the 495 test and coverage runs had ended and no top-level testbench
       was built.
   * - Shared test and coverage builds, shared tile library, parallel jobs
       from ``nproc``, builds at ``nice`` 10
     - 2
     - 107 min 20 s
     - Passed: 261 test runs (260 passed, 1 known failing), 30 mutant
       rows, coverage of 99.0 % of lines and 99.3 % of branches, six proofs,
       lint and elab. Elab ended after 13 min 7 s, lint after 14 min 47 s,
       formal after 18 min 55 s, the mutants after 99 min 9 s and the test
       and coverage step after 107 min 14 s. 12,207 s of CPU time, with
       1.89 cores busy on average. The test builds took 5,727 s of it, the
       test runs 1,823 s, the mutant builds 2,448 s and the mutant baseline
       784 s. 5.5 GB at most over all processes and 4.0 GB in one.
   * - Commit dc23653: coverage out of CI, shared runtime objects, mutant
       baseline from the test step, locked builds in a lane of their own,
       ccache, jobs capped by free memory
     - 2
     - 62 min 6 s
     - Passed: 281 test runs (280 passed, 1 known failing), 30 mutant
       rows, seven proofs, lint and elab. Formal ended after 8 min 31 s,
       lint after 13 min 52 s, elab after 14 min 42 s, the mutants after
       53 min 37 s and the test step after 62 min 2 s. 7,132 s of CPU time,
       with 1.91 cores busy on average. The test builds took 4,385 s of it
       and the test runs 1,092 s. 7.0 GB at most over all processes
       (sampled every 15 s) and 4.2 GB in one.
   * - 21 proofs, the tile rate testbench, registers at the unit
       boundaries, ``noc_elab`` with both mesh sizes in one build
     - 2
     - stopped after 55 min
     - Formal ended after 15 min 44 s, elab after 16 min 32 s and lint
       after 18 min 58 s. When the run was stopped, 273 test runs and 23
       mutant rows had passed, ``noc_elab`` and ``tile_rate`` were still
       building, and ``noc_elab_full`` and seven mutant rows had not
       started. Eight-core ``.ci/run`` on the same tree: 38 min 22 s,
       every step passing.
   * - Present tree: the 2x2x4 and 4x4x4 tile libraries shared by the
       ``noc_elab`` testbenches, -O0 for the short runs, 23 proofs
     - 2
     - 36 min 23 s
     - Passed: 310 test runs (309 passed, 1 known failing), 30 mutant
       rows, 23 proofs, lint and elab. Elab ended after 11 min 2 s, formal
       after 10 min 25 s, lint after 13 min 13 s, the mutants after 36 min
       9 s and the test step after 36 min 21 s. 4,355 s of CPU time (4,091 s
       user), with 1.99 cores busy on average, and 4.6 GB in the largest
       process. Layouts ran on four other cores and a saturation run on two
       more, so the disk and the 24 GB were shared.

The longest chain of a run is the lane of locked builds, which builds the
4x4x4 mesh and ``noc_elab_full`` one after another. ``noc_elab_full`` lists
the same tile sources as the 4x4x4 mesh, the saturation monitor included,
so it links the tile library that the mesh build made earlier in the run
and verilates only the tier logic and its harness. ``noc_elab`` and
``noc_elab_z4`` build ``tb_noc_elab`` at 2x2x2 and 2x2x4 (its ``MESH_Z``
parameter) around a tile library. ``noc_elab_z4`` lists the same tile
sources as ``mesh_small`` and links its library, and ``noc_elab`` builds a
library of its own at 2x2x2. Neither takes more than 0.6 GB, so both build
in the ordinary slots after ``mesh_small``. ``noc_elab``, ``noc_elab_z4``,
``noc_elab_full`` and ``tile_rate`` are compiled at -O0, because their runs
are short and -O1 would cost more in the build than it saves in the runs.
``tile_rate`` starts with the first builds outside the lane.

The table gives each large build of the present tree alone, as the build
step of ``make test`` runs it, under ``/usr/bin/time -v`` at ``nice`` 10
on four cores that other builds and a layout loaded (``taskset -c 4-7``,
``JOBS=2``) and without ccache. Wall times on that load say little and
are left out. The ``noc_elab_full`` and ``noc_elab_z4`` rows are the builds
that take the library from the 4x4x4 and 2x2x4 mesh, and each library is
counted in a row of its own.

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - Build
     - CPU time
     - Largest process
     - Notes
   * - ``tile_rate``
     - 382 s
     - 1.9 GB
     - Eight tiles at two mesh sizes, verilated inline. Its 13 runs took
       502 s.
   * - ``noc_elab_full``
     - 152 s
     - 0.5 GB
     - The tile library was verilated and compiled by an earlier build.
       Its four runs took 153 s.
   * - 4x4x4 mesh
     - not measured alone
     - not measured
     - 984 s within the stopped two-core run, its tile library included
   * - Tile library of the 4x4x4 mesh
     - 140 s
     - 0.6 GB
     - Built once per run by the mesh build, at -O1. Taken as the
       difference between ``noc_elab_full`` with and without its own
       library (292 s and 152 s).
   * - ``noc_elab``
     - 134 s
     - 0.6 GB
     - Eight tiles at 2x2x2, its own tile library included. Its three runs
       took 2 s.
   * - ``noc_elab_z4``
     - 34 s
     - 0.4 GB
     - Sixteen tiles at 2x2x4. The tile library was built by an earlier
       build. Its four runs took 11 s.
   * - Tile library of the 2x2x4 mesh
     - 97 s
     - 0.6 GB
     - Built once per run by ``mesh_small`` or ``noc_elab_z4``, whichever
       takes it first, at -O1. Timed alone.

The two-core ``.ci/run`` of the present tree is the last row of the table
of runs above.

Each step was also timed alone on the same two cores, one after another, on
the tree before coverage left CI and before ccache (commit 3ee5ddf). The
test and coverage step was not timed alone.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16

   * - Command
     - Wall time
     - CPU time
     - Largest process
   * - ``make lint``
     - 1 min 54 s
     - 114 s
     - 1.0 GB
   * - ``make elab``
     - 1 min 50 s
     - 119 s
     - 2.2 GB
   * - ``make formal`` (three proofs at a time)
     - 3 min 1 s
     - 325 s
     - 1.2 GB
   * - ``make mutants-ci MUTANT_JOBS=1 MUTANT_FLAGS=--no-baseline``
     - 16 min 16 s
     - 1,262 s
     - 0.8 GB

``make ci`` has not been timed on eight cores since coverage left CI.

``make formal`` took 2 minutes 35 seconds within ``.ci/run`` on the idle
8-core machine, and 26 minutes 27 seconds with two proofs at a time on the
same machine at a load average of about 40 (section Formal proofs).

Coverage
--------

``make coverage`` builds every unit testbench and the 2x2x4 mesh
(``mesh_small``) with Verilator's ``--coverage-line`` and
``--coverage-user`` in ``build/coverage``, runs every line of their
``tests.txt``, merges the coverage files of the runs with
``verilator_coverage --write`` and judges the merged file with
``scripts/coverage_report.py``. The runner takes the switch ``COVERAGE=1``
for these builds and adds the cover points of ``dv/coverage/cover.f`` to
every build that contains ``bn_pkg``. The uncovered lines and branches are
listed in ``build/coverage/report/uncovered.txt``, and annotated sources are
written to ``build/coverage/report/annotated``.

Only the product RTL under ``rtl/`` is counted. The bound checkers in
``rtl/chk/`` are assertions, so their lines are left out and their cover
properties are judged as cover points instead. Testbench code under ``dv/``
is not counted. Points of one source line are summed over every instance,
parameter set and testbench, so a line counts as covered if any build ran
it.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Figure
     - Verilator points counted
     - Covered when
   * - Lines
     - ``line`` points, one per statement block (the body of an always
       block, function or task, and of each if, else and case arm). Each
       point carries the source lines of its statements, and each of those
       lines is counted once.
     - A block that contains the line has run at least once. Continuous
       assignments and declarations have no line point and are not counted.
   * - Branches
     - ``branch`` points: the if and else arm of every if statement (an
       else that is not written is counted too), every case item including
       default, and both arms of every ``?:``, also in continuous
       assignments.
     - The arm has been taken at least once.

Code that no build elaborates (a generate arm for another size) has no
point and is not counted. So that
a whole unit cannot drop out unseen, ``make coverage`` fails if a file with
an always block has no point at all, and it prints the files without a
point. These are the packages, the interfaces, ``bn_tier``, ``bn_noc`` and
``bn_link_iso``. The last three hold only instances, generate blocks and
continuous assignments without ``?:``.

The 4x4x4 mesh is not built for coverage. It is made of the same modules
as the 2x2x4 mesh, and the unit testbenches of the route function, the cost
unit and the router run those with 4x4x4 parameters, where a node can have neighbors on both sides of an
axis. Whether the 4x4x4 mesh reaches a line that none of these reaches has
not been measured.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file,
a line, a range or a pattern, and the reason. Only lines that no build can
reach are excluded: default arms of case statements whose state holds only
the named values after reset, and constant functions that run only at
elaboration. ``make coverage`` fails if an exclusion matches no line or
removes no point, so an exclusion cannot outlive its code.

The target fails if a tool is missing, a run that is not known failing
leaves no coverage file, a line of the merged file cannot be read, a figure
is under 90 % or a cover point is 0 or missing. A miss that has been looked
at and cannot be closed yet is listed in ``dv/known_failing.txt`` under a
key ``coverage/<what>`` (``coverage/line``, ``coverage/branch``,
``coverage/CP-LK-05`` or ``coverage/cover/<file>:<line>``) and in the
known-issues list. It is then reported as a known miss and does not fail
the target.

Coverage builds go to ``build/coverage``, and ``make test`` on its own
keeps its builds without counters in ``build/test``. In ``make
test-coverage`` the two targets are one run, so these 16 testbenches are
built and run once, with counters. The counters cost little. On
``ni_init`` (17 runs, ``/usr/bin/time``) the coverage build took 68 s
against 48 s, and build and runs together took 91.5 s of CPU time against
72.5 s.

Results
~~~~~~~

The figures below come from ``make coverage`` on the tree of commit
dc23653, the first tree whose CI leaves coverage out: the coverage builds
of the 15 unit testbenches and ``mesh_small``, run on their ``tests.txt``
lines (250 runs), merged with ``verilator_coverage --write`` and judged by
``scripts/coverage_report.py`` with the exclusions in place. The one run
listed as known failing (``vlink/loop_drift``) stops on its failure and
writes no coverage file, so 249 files were merged. A unit groups its own
files (``bn_ni_init`` takes every ``bn_ni_init_*`` file, ``bn_pwr`` takes
``bn_link_iso``). Both figures meet the 90 % target in every unit.

.. list-table::
   :header-rows: 1
   :widths: 28 18 12 18 12

   * - Unit
     - Lines
     - Line %
     - Branches
     - Branch %
   * - bn_alloc
     - 98/98
     - 100.0
     - 18/18
     - 100.0
   * - bn_cost
     - 118/128
     - 92.2
     - 86/90
     - 95.6
   * - bn_csr
     - 48/48
     - 100.0
     - 20/20
     - 100.0
   * - bn_inport
     - 69/69
     - 100.0
     - 60/60
     - 100.0
   * - bn_ni_init
     - 164/164
     - 100.0
     - 142/142
     - 100.0
   * - bn_ni_tgt
     - 114/114
     - 100.0
     - 96/96
     - 100.0
   * - bn_pwr
     - 47/47
     - 100.0
     - 29/30
     - 96.7
   * - bn_recover
     - 19/19
     - 100.0
     - 30/30
     - 100.0
   * - bn_route
     - 41/41
     - 100.0
     - 4/4
     - 100.0
   * - bn_router
     - 30/30
     - 100.0
     - 14/14
     - 100.0
   * - bn_rst_seq
     - 11/11
     - 100.0
     - 8/8
     - 100.0
   * - bn_tile
     - 35/35
     - 100.0
     - 8/8
     - 100.0
   * - bn_vlink
     - 123/123
     - 100.0
     - 76/76
     - 100.0
   * - bn_xbar_out
     - 27/27
     - 100.0
     - 18/18
     - 100.0
   * - rtl/lib wrappers
     - 15/15
     - 100.0
     - 26/26
     - 100.0
   * - Total
     - 959/969
     - 99.0
     - 635/640
     - 99.2

Every cover property of the bound checkers and every one of the test
plan's 20 cover points was hit. ``CP-LK-05`` asks for 6 entries in the
vertical crossing FIFO, the largest occupancy the link pair proofs find
(section FIFO occupancy), and was hit once. An earlier version of the
point, which asked for a full FIFO, was never hit.

The 10 lines and 5 branches still uncovered are listed below. None is
excluded.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Place
     - Why it is not reached
   * - ``bn_cost``, bodies of ``axis_coord`` and ``axis_size`` (6 lines),
       and the if arms in ``toward``, ``neighbor_exists`` and ``order``
       (4 branches)
     - The results of these functions are checked by the cost tests, but
       their counters stay at 0. The cause inside Verilator has not been
       looked into.
   * - ``bn_cost``, ``mesh_mask`` (4 lines)
     - A constant function that sets the localparam ``IN_MESH``. It runs at
       elaboration only and is a candidate for an exclusion.
   * - ``bn_pwr``, the saturated idle count (1 branch)
     - The 24-bit idle counter saturates after 2^24 - 1 idle cycles, and
       no run stays idle that long.

Run times were measured only on the shared 8-core machine while other
work kept it loaded, so they are upper bounds. ``make coverage`` on the
tree of commit dc23653 took 63 minutes 9 seconds with ``JOBS=3`` on six
cores at a load average of about 30, with 3,101 s of CPU time and 2.5 GB in
the largest process (``/usr/bin/time -v``). Split into two parallel runs
at a load average of about 13, the coverage runs took 21 minutes (the unit
testbenches 13 minutes 10 seconds, and ``mesh_small`` with ``JOBS=3`` 21
minutes 3 seconds, of which 546 seconds to build). Within ``make ci``,
when CI still ran coverage, at a load average of 25 to 38, the coverage
step took 3,236 seconds (54
minutes), of which 1,669 seconds were the ``mesh_small`` build, against
1,449 seconds for the build of the same testbench without counters that
``make test`` ran at the same time. On an idle machine the ``mesh_small``
build takes about 3 minutes without counters. No ``make
coverage`` run on an idle machine was made.

Acceptance items
----------------

The plan refers to the requirement's acceptance items by these labels.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Label
     - Item
   * - A1
     - All 64 initiators run random AXI4 mixes with backpressure, errors and a
       full-network reset mid-traffic, and a shadow-memory scoreboard sees
       every transaction exactly once, in AXI ID order.
   * - A2
     - Saturation of at least 0.30 flits/cycle/node under uniform traffic in
       balanced mode with cost selection, and the comparison against
       conventional mode with buffer-level selection per pattern.
   * - A3
     - Zero-load latency of at most 3 cycles per horizontal hop, 6 per
       vertical hop and 4 at each NI.
   * - A4
     - Router enables at 5 % load, gating after 2,000 idle cycles, wake
       penalty of at most 10 cycles, no flit lost.
   * - A5
     - Traffic passes across swept and drifting tier phases, including
       exactly half a cycle.
   * - R
     - Each reset alone, in mid-traffic, and an access in the first cycle
       after each reset ends.
   * - I1
     - Every hop minimal and legal, admissible set never empty, no dead end,
       exhaustively for every node, input port and destination.
   * - I2
     - Credits conserved, no flit lost, duplicated or interleaved within a VC.
   * - I3
     - Cost tables converge to the legal hop count within 64 times the
       diameter in an idle network.
   * - C1 to C4
     - The corner cases: wake in the commit cycle (C1), a 9-flit write
       behind saturated reads with a full reorder buffer (C2), cost
       saturation under hotspot load (C3), and a destination whose remaining
       column or row forbids the needed turn (C4).

Unit testbenches
----------------

Route (dv/unit/route)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``route_balanced``
     - Every node, input port and destination in balanced mode against the
       routing model: minimal, legal, non-empty, no dead end, the pick is the
       lowest-numbered member. The channel dependency graph of every
       reachable route has no cycle.
     - I1
   * - ``route_conventional``
     - The same for conventional odd-even
     - I1
   * - ``route_xyz``
     - The same for XYZ, where the set has one member
     - I1
   * - ``route_corner``
     - Named cases where the remaining column or row forbids the turn
     - I1, C4

Allocator (dv/unit/alloc)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``alloc_random``
     - Grants cycle by cycle against a model of the separable allocator,
       class isolation, one grant per input and output
     - I2
   * - ``alloc_fairness``
     - Round robin at both levels under full load
     - I2
   * - ``alloc_starve``
     - A request head that keeps failing VC allocation does not starve the
       response half of the Local port
     - I2

Router (dv/unit/router)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``router_latency``
     - Three cycles per hop for a lone head
     - A3
   * - ``router_stream``
     - One flit a cycle per output, credits conserved
     - I2
   * - ``router_xyz``, ``router_balanced_buffer``,
       ``router_balanced_buffer_odd``, ``router_conventional_buffer``,
       ``router_conventional_buffer_even``
     - Random traffic in each mode and selection, at odd and even nodes.
       Every output is a member of the admissible set, ordered packets take
       the pick, buffer selection takes the most credits, next-hop route
       fields match the routing model, no flit lost or duplicated.
     - I1, I2
   * - ``router_balanced_cost``
     - Random traffic in balanced mode with cost selection. The testbench
       plays the six neighbors and sends them tables in which one minimal
       axis is 40 cheaper toward most destinations, and changes them every
       1,500 cycles. Each adaptive head must take the port that the rank
       rule gives for the copies in force when it arrives, ordered heads
       keep the pick, every link carries the same cost entry, and once
       traffic stops the router's sent table equals the cost model's.
     - I1, I2
   * - ``router_saturated``
     - Full offered load with downstream stalls, no loss, no interleaving
       within a VC
     - I2
   * - ``router_reset_mid``
     - Reset under traffic, every credit counter restarts at zero and is
       refilled
     - I2, R

Cost unit (dv/unit/cost)
~~~~~~~~~~~~~~~~~~~~~~~~

The testbench plays the six neighbors of one ``bn_cost``. It sends each
neighbor's table one entry a cycle per link, resends it whole on every
bring-up, and keeps the last value the unit sent for every destination. The
cost model (``dv/model/bn_cost_model_pkg.sv``) gives the expected entry from
the copies the testbench has sent, the routing model's admissible set from
Local, and the routed-flit count run through the decay rule. Because the
specification fixes settled values rather than cycle timing, a table is
compared once the unit has been quiet for 300 cycles, and a test fails if it
does not settle within 20,000. After every reset the links are held down for
100 cycles, in which the unit must send no entry, and ``idle_o`` must be high
at the end of them.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``cost_recompute``, ``cost_recompute_odd``,
       ``cost_recompute_conventional``, ``cost_recompute_xyz``
     - Bursts of random neighbor entries, then every entry against the model,
       in each mode
     - I3
   * - ``cost_saturate``
     - Neighbor values of 240 to 254 with c at 112 and at zero, entries
       saturate at 254 and 255 is never sent
     - C3
   * - ``cost_edge_low``, ``cost_edge_high``
     - Corner routers with three links, edge copies never chosen
     - I3
   * - ``cost_decay``
     - Steady routed counts for several shifts and clamps (including clamp
       0 and shift 0) give c from the decay rule, then decay to zero, then
       random pulses
     - I3
   * - ``cost_hyst_1``, ``cost_hyst_4``, ``cost_hyst_16``
     - While the unit is kept busy, no sent entry moves by less than the
       threshold and an entry moved by exactly the threshold is sent. Held
       entries are flushed once the updates stop, and the table is exact.
     - I3
   * - ``cost_resend``
     - Each of the six links goes down and up. The whole table is resent,
       and the copy of a neighbor that changed while its link was down is
       refreshed.
     - I3, R
   * - ``cost_rank``, ``cost_rank_edge``
     - ``rank_o`` for eight random lookups a cycle against the model, with
       many ties and random sleeping neighbors
     - I3
   * - ``cost_reset_mid``
     - Reset in the middle of neighbor updates and routed pulses. No entry is
       sent in reset, the rank in the first cycle after reset follows the
       hop-count copies, and bring-up resends the whole table.
     - R
   * - ``cost_idle``
     - After bring-up the unit sends nothing for 3,000 cycles and
       ``idle_o`` stays high
     - I3
   * - ``cost_random_init``, ``cost_random_init_edge``
     - From random initial state, then random neighbor bursts as in
       ``cost_recompute``. The corner router (node 0) is the one whose
       all-zero start hides a wrong reset value in the recompute pipeline.
     - R

Vertical link (dv/unit/vlink)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``phase_0``, ``phase_quarter``, ``phase_half``,
       ``phase_three_quarters``, ``phase_lead``, ``phase_lag``
     - Flits and cost entries cross in order at fixed phases, hop of at most
       five cycles (the design target), FIFO never overflows
     - A5, I2
   * - ``load_full``, ``drain_slow``
     - Full load with and without a slow receiver, credits conserved
     - I2
   * - ``drift_forward``, ``drift_back``
     - Slow phase drift in both directions
     - A5
   * - ``loop_0``, ``loop_half``, ``loop_drift``
     - Credit loop of at most eight cycles
     - A5
   * - ``random_init``, ``reset_random_init``
     - Start from random flop contents
     - R
   * - ``reset_low``, ``reset_high``, ``reset_both``,
       ``reset_aligned_low``, ``reset_aligned_high``,
       ``reset_aligned_both``, ``reset_half``, ``reset_drift``
     - Link down and bring-up under load: poisoned tails close open
       packets, the router keeps its credits while the bond counts restart,
       bring-up never waits for empty VCs
     - R, I2
   * - ``skew_traffic``, ``reset_skew_low``, ``reset_skew_high``,
       ``reset_skew_drift``
     - Alive, pointer and data bits arriving a cycle apart. The staged reset
       keeps a stale entry out of the running side.
     - R, I2
   * - ``reset_slow_advert``, ``reset_slow_advert_light``
     - A router input slow to advertise its free slots after reset, under
       heavy and light load
     - R
   * - ``reset_full_input``, ``reset_saturated``
     - Link resets while the receiving router input is full or drains
       slowly
     - R, I2

Initiator NI (dv/unit/ni_init)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``ni_init_latency``
     - Four cycles each way
     - A3
   * - ``ni_init_basic``, ``ni_init_backpressure``
     - Random mixes, per-ID order, packet formats, first-hop route fields
     - A1
   * - ``ni_init_errors``
     - DECERR and len > 7 SLVERR in ID order, W beats consumed
     - A1
   * - ``ni_init_poison``
     - Poisoned read responses and slice errors per beat
     - A1
   * - ``ni_init_full``, ``ni_init_full_stall``
     - 32 reads and 32 writes outstanding, AR and AW stalled while full
     - A1, C2
   * - ``ni_init_recover``, ``ni_init_reset``, ``ni_init_mix``
     - Recovery pulses, resets and their mix: epoch advance, stale
       responses discarded, aborted transactions answered only after recovery
     - R
   * - ``ni_init_hold``
     - Injection hold at packet boundaries
     - R
   * - ``ni_init_small_mesh``
     - Nodes outside a smaller mesh are unmapped
     - A1
   * - ``ni_init_same_target``
     - Two IDs to two targets with delayed responses, per-ID order
     - A1
   * - ``ni_init_por``
     - ``por_n`` among resets and recovery pulses. After ``por_n`` the
       epoch starts again from its power-on value.
     - R

Target NI (dv/unit/ni_tgt)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``ni_tgt_smoke``, ``ni_tgt_random_1`` to ``ni_tgt_random_3``
     - Slice accesses and response packets against the request packets
     - A1
   * - ``ni_tgt_latency``
     - Four cycles each way
     - A3
   * - ``ni_tgt_aw_after_w_1``, ``ni_tgt_aw_after_w_2``
     - A slice that holds AWREADY until WVALID
     - A1
   * - ``ni_tgt_errors``
     - Slice SLVERR and DECERR passed through per beat and on B
     - A1
   * - ``ni_tgt_poison``
     - Writes closed by a poisoned tail finish with zero-strobe beats and
       return the slice's BRESP
     - A1, R
   * - ``ni_tgt_backpressure``, ``ni_tgt_full_rate``
     - Stalls on every channel, and one beat a cycle sustained
     - A1
   * - ``ni_tgt_mode_balanced``, ``ni_tgt_mode_conv``, ``ni_tgt_mode_xyz``
     - Response first-hop route fields in each mode
     - I1
   * - ``ni_tgt_reset``, ``ni_tgt_reset_early``
     - Reset under traffic and early after start, with the slice reset too
     - R

NI pair (dv/unit/ni_pair)
~~~~~~~~~~~~~~~~~~~~~~~~~

Both NIs back to back through router models, with a shadow memory.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``ni_pair_smoke``, ``ni_pair_random_1`` to ``ni_pair_random_3``
     - End-to-end data and order in each mode
     - A1
   * - ``ni_pair_errors``
     - Unmapped, overlong and slice errors
     - A1
   * - ``ni_pair_aw_after_w``, ``ni_pair_backpressure``
     - Slice and link backpressure
     - A1
   * - ``ni_pair_hot_lines``
     - Many accesses to few lines, narrow transfers
     - A1
   * - ``ni_pair_full_rate``
     - Full outstanding counts at one request a cycle
     - A1
   * - ``ni_pair_reset``, ``ni_pair_reset_early``
     - Reset in mid-traffic and soon after start
     - R

Storage wrappers (dv/unit/lib)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lib_macros`` checks the RAM wrappers in their flop and macro shapes
against a reference array.

Recovery controller (dv/unit/recover)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``recover_stack`` joins four ``bn_recover`` instances through their bond
status and drives each tier's quiet input. It runs a staggered power-up, a
tier reset while another tier drains, back-to-back resets and a
full-network reset, and checks that every tier enters recovery, that no
tier leaves while any tier is still busy, and that every tier leaves in the
end (items R and CP-RS-04). ``recover_poweron`` (and ``recover_poweron_seq``
through ``bn_rst_seq``) powers the whole stack up 63 ways: the tiers leave
reset bottom first, top first or middle first, 0 to 12 cycles apart, and
each tier's tiles stay busy for 0, 12 or 24 cycles after its release, as
link bring-up keeps them. Every tier must leave recovery and then never
enter it again, because a second entry aborts what the tier has injected,
and the stack must agree on the reset mode.

Tile rate (dv/unit/tile_rate)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_rate.sv`` times packets and counts flits at the ports of eight
``bn_tile`` instances, with monitors of its own and no view inside a tile.
Four tiles form a row on one clock (a 4x1x1 mesh, like the tile pair), and
four form a column joined through the bond (a 1x1x4 mesh) with each tier on
its own clock (``bn_clk_gen``). Tier k runs k times the bond phase behind
tier 0, so every bond has the same phase, and a stream down the column sees
its complement. Each tile has an initiator and a slice model that take and
answer one beat a cycle, and a power controller model. Routing is balanced
with cost selection and every setting is at its reset value.

The scoreboard checks every AW, AR and W beat at the slice against what the
initiator sent, with writes of one ID to one target in AW order, and every B
and R beat at the initiator against a shadow memory. A monitor on every
horizontal output and every bond checks that the flits of one packet are
contiguous on their VC, that each packet type keeps to its VCs and that an
edge port carries nothing. On the bond it takes each entry as the receiver's
read pointer moves past it, and times it at the sender's write pointer.
Before the first flit, each monitor also checks the depth of the input it
feeds: the credits that a horizontal input returns after reset must be 5
per VC, and the credit count that a vertical input lends across the bond
must be 8 per VC (``DEPTH_HORIZ`` and ``DEPTH_VERT``).

Every event is timed at the clock edge that samples it, and a time between
two tiers is rounded up to whole cycles of the later clock. A hop is timed
from a head flit at one tile's output to the same head at the next tile's
output, which equals the time from one router's input to the next router's
input (Interface Specification, section Latency). A horizontal hop is timed
between two horizontal outputs and a vertical hop between two Up or two
Down outputs, so that both ends include the same output stage. The
end-to-end limit adds 4 cycles for each NI, 3 per horizontal hop and 6 per
vertical hop, counts the last router's pass into the NI as one horizontal
hop, and allows a read response one cycle more, because its NI figure
starts at the first data flit. Where a path starts or ends on a horizontal
output, the NI and its router are also held to 7 cycles (8 for a read
response).

The stream runs 120 writes of 8 beats (9 flits each, on REQ0) along the row
and the column at once, first toward the far end and then back, and counts
the REQ0 flits at every link of the path over 600 cycles that start 100
cycles after the first flit. Full rate is a flit in every cycle of the
window. Every line is then read back across the network.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``hop_phase_0``, ``hop_phase_quarter``, ``hop_phase_half``,
       ``hop_phase_three_quarters``, ``hop_phase_lead``, ``hop_phase_lag``
     - One packet in flight, routers clock-gated between packets: a write
       and a read of 1 and of 8 beats each way over 3, 1 and 0 hops in the
       row and the column, with bond phases 0, 625, 1,250, 1,875, 1 and
       2,499 ps of the 2,500 ps period. Every horizontal hop 3 cycles or
       fewer, every vertical hop 6 or fewer, every path within its
       end-to-end limit, every beat as written, every input's depth
     - A3, A5
   * - ``hop_ungated_half``
     - As ``hop_phase_half`` with clock gating off (``GATE_THRESHOLD`` 0)
     - A3, A5
   * - ``stream_phase_0``, ``stream_phase_quarter``, ``stream_phase_half``,
       ``stream_phase_three_quarters``, ``stream_phase_lead``,
       ``stream_phase_lag``
     - One VC at full rate over every horizontal link East and West and
       every bond Up and Down, at the same six bond phases. Every flit
       crosses every link of its path once, and every write and read-back
       beat is as written
     - A5, I2

Every hop in the row takes 3 cycles and every path is within its limit.
Each vertical hop is given in the table in picoseconds, from the sender's
edge to the receiver's, and in whole cycles of the receiver's clock. Every
horizontal link carried 600 flits in its 600-cycle window, and so did every
bond, Up and Down, at every phase. A request from the bottom to the top of
the column took 20 to 22 cycles end to end (limit 29).

.. list-table:: Vertical hop and stream at the tile ports (``TESTS=tile_rate make test``)
   :header-rows: 1
   :widths: 28 24 24 24

   * - Bond phase (upper tier behind the lower)
     - Hop Up
     - Hop Down
     - Stream on every bond, Up and Down, in flits/cycle
   * - 0
     - 12,500 ps, 5 cycles
     - 12,500 ps, 5 cycles
     - 1.000
   * - 1 ps
     - 10,001 ps, 5 cycles
     - 12,499 ps, 5 cycles
     - 1.000
   * - 625 ps
     - 10,625 ps, 5 cycles
     - 11,875 ps, 5 cycles
     - 1.000
   * - 1,250 ps
     - 11,250 ps, 5 cycles
     - 11,250 ps, 5 cycles
     - 1.000
   * - 1,875 ps
     - 11,875 ps, 5 cycles
     - 10,625 ps, 5 cycles
     - 1.000
   * - 2,499 ps
     - 12,499 ps, 5 cycles
     - 10,001 ps, 5 cycles
     - 1.000

Top-level testbenches
---------------------

Mesh (dv/top/mesh and dv/top/mesh_small)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh testbench runs every node with per-tile AXI traffic generators,
memory slices with random latency and ready backpressure, a bond model with
a phase per tier, and a shadow-memory scoreboard that accepts every outcome
the Interface Specification allows. Each node's generator, slice and two
port checkers sit in one harness (``dv/common/bn_node_harness.sv``), which
the network testbench shares.

``mesh`` builds the testbench at 4x4x4 and ``mesh_small`` at 2x2x4. Each
verilates ``bn_tile`` once as a library (``--lib-create``) with its bound
checkers and the route legality binds, from its own ``tile.f``, and links
it into every node. The runner gives the library's wrapper the tile's
parameters, and the wrapper stops the run if a tier passes other values
than the library was built for. The tier and testbench are built around
the wrapper with ``-fno-inline``. The ``mesh`` build holds the lock
``/tmp/bn_mesh444.lock`` from the library to the link, so that only one
4x4x4 build runs on a machine at a time. The runner keys each library by
the expanded source list of its ``tile.f`` and shares it among the builds of
one run whose ``tile.f`` expands the same. ``noc_elab_full`` lists the same
tile sources as ``mesh`` and ``noc_elab_z4`` the same as ``mesh_small``, the
saturation monitor included, so they link those libraries. The
``mesh_small`` build takes 3
minutes 10 seconds (1.4 GB peak), against 28 minutes when it was built as
a whole.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - 4x4x4 build step
     - Time
     - Peak memory
   * - Tile library, verilation and compile
     - 2 min 25 s
     - 150 MB to verilate
   * - Testbench around the library, verilation
     - 1 min 17 s
     - 817 MB
   * - Testbench, compile and link
     - 3 min 13 s
     - about 2.4 GB per compiler
   * - Whole build (``TESTS=mesh/latency``)
     - 6 min 55 s
     - 3.1 GB
   * - Whole mesh with ``-fno-inline``, verilation only (for comparison)
     - 19 min 51 s
     - 6.8 GB

The library build emits 15 MB of C++ and the testbench around it 86 MB,
against 808 MB for the whole mesh with ``-fno-inline``. The 4x4x4 mesh
simulates about 200 cycles a second. Times are from ``/usr/bin/time -v``
and the runner's log on the shared 8-core machine.

``make test`` runs the lines of ``dv/top/mesh/tests.txt`` on every
landing. The longer 4x4x4 runs and the 4x4x4 power runs are in
``dv/top/mesh/tests_full.txt`` (``make test-full``).

The scoreboard checks every transaction exactly once and in AXI ID order.
Every read is answered from one slice read of the same shape that ended
after the read was issued. A read that no reset event can have cut must
match the slice read's whole burst. A read in flight at a reset event may
have been aborted, so it is matched only on its beats up to the last one
that is not SLVERR, and a read with only SLVERR beats claims no slice read.
An SLVERR beat carries RDATA 0 whether the slice or the abort produced it,
so it never identifies a slice read.
A request is exposed to a reset event when it is open as a reset pin falls,
or is taken by another tier before the event has reached every tier. Only an
exposed request may be answered SLVERR for an abort. The Interface
Specification bounds that time only by the reset tier leaving reset, so the
``reset_skew`` runs end the exposure when the reset tier's ports open again.
The other runs end it when the pins rise, which their pulses of 20 cycles or
more make equivalent. A tier that leaves its own reset while another tier is
still in reset is in recovery from its first cycle, so the requests it takes
from then on are not exposed.

The scoreboard also judges every write that a reset event found unperformed
at its slice, including those still waiting in their NI. The testbench takes
the first rising ``held_busy`` on any tier's bond status output after the
reset pins rise as the end of recovery. Every tier is in recovery from three
cycles after the last pin rises until then, because every reset pulse in the
mesh runs outlasts the reset sequencer's hold. Each such write is judged by
its answer.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Answer
     - Fault when the write is performed at its slice
   * - None, because its own tier was reset (dropped)
     - After recovery ended, or after a write issued once the reset ended
       (Recovery, step 4)
   * - SLVERR that the slice did not give (aborted)
     - After recovery ended, after a write issued once the reset ended, or
       after its response (Recovery, step 4 and the rule below the steps)
   * - The slice's OKAY
     - While every tier was in recovery (Recovery, steps 2 and 3), or after
       a newer write of the same ID from the same initiator that the slice
       also answered (Ordering)
   * - The slice's own error
     - After a newer write of the same ID, as above

A write answered by its slice and performed after recovery was held in its
NI through recovery. It may land after writes issued once the reset ended,
and the scoreboard prints each such write with the rules that allow it
(Recovery, steps 2 and 5, with Ordering or Errors). The check is on in every
mesh run, and ``+check_late_writes=0`` turns it off. The first part, a
dropped or aborted write performed after a write issued once the reset
ended, is the property of the ``LOCAL_RECOVERY`` model fault. The harness
counts the reads and writes open at each initiator port, and every mesh run
fails if any initiator has more than 32 of either kind open at once.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - mesh ``random_fill``
     - Random mixes on all 64 initiators with slice errors, DECERR, over-long
       bursts and ready backpressure. Responses are held at every initiator
       until it has all 32 read and 32 write slots in use, and the test fails
       unless all 64 initiators got there.
     - A1
   * - mesh ``random_busy``
     - Random mixes at full outstanding counts with 16 IDs, no gaps, half the
       ready cycles stalled and slices that hold AWREADY until WVALID
     - A1
   * - mesh ``full_reset``
     - Full-network reset in mid-traffic with slice errors, DECERR and
       over-long bursts, then traffic from the first cycle after reset
     - A1, R
   * - mesh ``tier_reset_0`` to ``tier_reset_3``
     - Each tier's ``rst_n`` alone in mid-traffic on all 64 initiators with
       slice errors, then traffic from the first cycle after reset
     - A1, R
   * - mesh ``poweron_first_access``, ``poweron_first_access_all``
     - Traffic that starts in the first cycle after power-on reset. The
       second run has no gaps between requests, so every one of the 64
       initiators presents a request in that cycle.
     - R
   * - mesh ``reset_first_por_all``
     - ``por_n`` of every tier in mid-traffic on all 64 initiators, with the
       checks of the ``mesh_small`` run of the same name
     - R
   * - mesh ``latency_modes``, mesh_small ``latency_modes``
     - Zero-load latency with one packet in flight, over three hops in x, in
       y and in z at 4x4x4 (one in x and y at 2x2x4), and to the far corner,
       in each of the five routing and selection modes set by
       ``set_mode_all`` and read back from ``MODE`` in every tier
     - A3
   * - mesh_small ``latency_modes_half``, ``latency_modes_sweep``,
       ``latency_modes_drift``, mesh ``latency_modes_half``
     - The same with every bond at half a cycle, at three other fixed
       phases, and with three tier clocks drifting, since the vertical hop
       bound holds at any phase
     - A3, A5
   * - mesh ``turn_corner``, mesh_small ``turn_corner``
     - Writes on the fixed path, then adaptive reads, between node pairs
       whose plane rules forbid a turn the packet would need later: toward
       an even column in an odd plane (rules 1 and 2), toward an even or odd
       row in an even plane (rules 4 and 5), and down from an odd plane
       (rule 3). The routing model first confirms that each pair has a
       minimal, legal turn on its paths that leads to a dead end. Every
       packet arrives, every read returns its write, and the route-legality
       checker judges every hop.
     - C4, I1
   * - mesh ``cost_saturation``, mesh_small ``cost_saturation``
     - ``COST_CFG`` is set to a clamp of 255 and a decay shift of 15 in every
       tier, then a hotspot burst to the central tiles of the top tier. Some
       entry must reach 254 and none may exceed it, and once every count is
       zero the tables must return to the legal hop counts within 64 times
       the diameter, with no packet lost.
     - C3, I3
   * - mesh ``write_behind_reads``
     - An 8-beat (9-flit) write from node 0 to node 3 while node 0 has all 32
       read slots in use with its read data held, and nodes 1 to 3 keep the
       row saturated with 8-beat reads in both directions. The write must
       complete with OKAY while the 32 reads stay open, then the reads drain
       in ID order.
     - C2
   * - mesh_small ``write_behind_mesh``, mesh ``write_behind_mesh``
     - Two same-ID 8-beat (9-flit) writes from node 0 to the far corner, so
       the fixed path turns in x, y and z, while every other initiator loads
       the far corner with reads of up to 8 beats and the far corner reads
       node 0. Node 0 first fills its 32 read slots with 8-beat reads and
       holds RREADY low until read data waits at its port, and the load is
       then given a second quota just before the writes. Both writes must
       complete with OKAY, in order, while the 32 reads stay open and the
       load keeps completing reads, and a read of the line afterwards
       returns the second write.
     - C2
   * - mesh ``local_recovery``, ``local_recovery_por``
     - A write held at its slice while its own tier resets (``rst_n`` of
       tier 0, ``por_n`` of tier 1), then a same-ID write from the reset
       initiator in its first cycle after reset and a write from another
       tier to the same address. Both new writes complete with OKAY, and a
       later read returns one of them, never the old write.
     - R
   * - mesh_small ``tier_reset_0`` to ``tier_reset_3``, ``tier_por_2``
     - Each tier's ``rst_n`` alone and one tier's ``por_n`` in mid-traffic
     - R
   * - mesh_small ``reset_first_rst_1``, ``reset_first_por_2``,
       ``reset_first_rst_all``, ``reset_first_por_all``
     - ``rst_n`` of tier 1, ``por_n`` of tier 2, and ``rst_n`` and ``por_n``
       of every tier, in mid-traffic. While a port is closed no AXI transfer
       completes and no valid leaves the tier. An APB read in the link-reset
       lead, while the core still runs, answers PSLVERR with 0. In the first
       cycle the ports open, at least one initiator offers an AXI request
       and an APB write to ``GATE_THRESHOLD`` is accepted and kept. The
       write's timing is taken from the sequencer's hold count, and the
       monitor judges the cycle from the tier's port state.
     - R
   * - mesh_small ``reset_write_order``
     - A write held at its slice across the reset of a tier between source
       and target is answered SLVERR, and a later write to the same address
       wins
     - R
   * - mesh_small ``reset_stale_read_src``, ``reset_stale_read_dst``
     - An old slice answer never reaches a newer read, for a reset of the
       source tier and of the target tier
     - R
   * - mesh_small ``reset_heavy_reads``
     - Reads between tiers 0 and 2 while tier 1 resets
     - R
   * - mesh_small ``reset_skew_*``, mesh ``reset_skew_*``
     - Reset pins released at offsets swept one cycle at a time (one run
       per sweep, one point per offset), with every initiator of the reset
       tiers presenting requests from its first cycle after reset, no gaps,
       and no slice errors, unmapped or over-long requests. The sweeps are
       ``rst_n`` against ``por_n`` at power-on (-4 to 4 and 12 to 24
       cycles), tier against tier (-3 to 3 cycles per tier), one tier
       against the rest, the release 1 ps after and 1 ps before a clock
       edge and at offset tier phases, pulses of 1 to 22 cycles, and
       ``por_n`` and ``rst_n`` of one tier and of every tier in mid-traffic.
       The testbench finds each port's first open cycle from its ready
       outputs. Every request taken in that cycle must be answered OKAY,
       since the Interface Specification (Resets, Reset inputs) holds it in
       its slot until recovery ends, and the rest go through the scoreboard.
     - R
   * - mesh_small ``phase_half``, ``phase_sweep``, ``phase_drift``
     - Traffic at half a cycle, at swept phases and drifting
     - A5
   * - mesh_small ``phase_drift_cover``
     - Random traffic in rounds while tier 1 drifts forward by 1 ps an edge,
       tier 2 back by 1 ps every second edge and tier 3 forward by 1 ps an
       edge, until every bond has passed through all 20 offset bins of a
       period with transactions open. The run fails unless every bin is hit
       under traffic and tier 1 passes exactly half a cycle against tier 0
       with transactions open.
     - A5
   * - mesh_small ``reset_alone_rst_0``, ``_rst_2``, ``_rst_3``,
       ``reset_alone_por_0``, ``_por_1``, ``_por_3``
     - ``rst_n`` or ``por_n`` of one tier alone in mid-traffic, two release
       points each, with the checks of ``reset_skew``. With
       ``reset_skew_pulse_rst_busy`` (``rst_n`` of tier 1) and
       ``reset_skew_por_tier_busy`` (``por_n`` of tier 2) every reset pin of
       every tier is covered alone, each with every request taken in the
       first open cycle answered OKAY.
     - R
   * - mesh ``cost_convergence``, mesh_small ``cost_convergence``
     - A hotspot burst to the central tiles of the top tier raises the
       tables. The testbench rebuilds every router's count from the tile's
       ``routed_o`` and watches the entries its cost unit sends. From
       the cycle every count is zero, each table must reach the legal hop
       count (found by a breadth-first search over legal moves and checked
       against the model's fixed point) within 64 times the diameter.
     - I3, C3

.. list-table:: Cost network figures
   :header-rows: 1
   :widths: 34 18 22 26

   * - Measure
     - Requirement
     - Measured
     - Measured by
   * - Convergence after a hotspot burst, 2x2x4 (diameter 5)
     - 320 cycles or fewer
     - 38 cycles, peak table value 76 during the burst
     - ``make test``, mesh_small ``cost_convergence``
   * - Convergence after a hotspot burst, 4x4x4
     - 576 cycles or fewer
     - 124 cycles (node 28), peak table value 68 during the burst
     - ``make test``, mesh ``cost_convergence``
   * - Saturation at 254 under hotspot load, then recovery, 2x2x4
     - 320 cycles or fewer once every count is zero
     - peak 254, recovered in 19 cycles
     - ``make test``, mesh_small ``cost_saturation``
   * - Saturation at 254 under hotspot load, then recovery, 4x4x4
     - 576 cycles or fewer once every count is zero
     - peak 254, recovered in 67 cycles (node 53)
     - ``make test``, mesh ``cost_saturation``
   * - Saturation under uniform traffic, balanced mode with cost selection
     - 0.30 flits/cycle/node or more (4x4x4)
     - 0.483 and 0.485 at 4x4x4 on two seeds (0.653 at 2x2x4), see Sustained load and saturation
     - ``make saturation``, mesh ``sat_uniform``; ``make test``, mesh
       ``sat_uniform_target``

The runs that assert ``rst_n`` in mid-traffic first stopped on the
allocator checker's ``a_sa_held_bids``, at the third clock edge after the
pin falls, as the tier's link reset begins. A link restart there takes an
output VC's credits back while a granted flit still waits, which the unit
proofs rule out by resetting each end once at the start. The assertion is
now checked only in cycles in which the flit is still offered and its output
VC holds a credit, and every ``mesh_small`` run passes with it.

On the 4x4x4 mesh, ``latency_modes``, ``reset_skew_poweron_por_rst``,
``reset_skew_poweron_tier`` and ``reset_skew_por_tier_busy`` of
``tests.txt`` and ``latency_modes_half``, ``write_behind_mesh`` and
``commit_neighbor_gate`` of ``tests_full.txt`` pass on the present RTL (a
build of 369 s, 4.6 GB at most). The other 4x4x4 lines, including every
``rst_n`` run in mid-traffic, were not run on it.

``make test-full`` adds three soak runs at 4x4x4 (``random_soak``,
``random_soak_errors`` and ``full_reset_soak``) with quotas four to ten
times longer.

Latency method
~~~~~~~~~~~~~~

The ``latency_modes`` run sends one read and one write at a time from node 0
to each node along x, then y, then z, and then to the far corner, with
zero-latency slices and no ready stalls, in each routing and selection mode
in turn. It reads ``MODE`` back from every tier before it times a mode. It
measures each one-way path from the handshake that completes at one port to
the first valid cycle at the other, in cycles of the receiving clock rounded
up, so that a path between tiers at different phases counts the receiving
tier's edges. The figure per hop is the rise over every hop of one axis
divided by the number of hops, rounded up (three hops in x, in y and in z at
4x4x4, one in x and y at 2x2x4). The longest single hop is the rise from the
node one hop back on the same axis, so a slow hop cannot hide in the
average. The figure per NI is half of the distance-0 figure less one hop in
x. The far corner is judged against the sum of the bounds, with the
ejection at the destination taken as one horizontal hop (35 cycles at
2x2x4, 47 at 4x4x4).

The run prints every figure and a table per mode, and fails if a figure per
hop or a single hop exceeds 3 cycles in x or y or 6 in z, an NI exceeds 4,
or the far corner exceeds its sum. Each figure is the largest over the four
paths (read request, read response, write request, write response). The
vertical bound holds at any phase, so ``mesh_small`` also runs the
measurement with every bond at half a cycle (``latency_modes_half``), at
phases of 625, 1,875 and 2,187 ps (``latency_modes_sweep``) and with three
tier clocks drifting (``latency_modes_drift``).

.. list-table:: Zero-load latency at 2x2x4 (``make test``, mesh_small ``latency_modes*``)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run
     - Hop in x and y
     - Hop in z, per hop and longest
     - NI
     - Far corner (node 53)
   * - Requirement
     - 3 or fewer
     - 6 or fewer
     - 4 or fewer
     - 35 or fewer
   * - ``latency_modes``, phase 0, every mode
     - 3
     - 5 and 5
     - 2 to 3
     - 29
   * - ``latency_modes_half``, every mode
     - 3
     - 5 and 5
     - 2 to 3
     - 28
   * - ``latency_modes_sweep``, every mode
     - 3
     - 5 and 5
     - 2 to 3
     - 29
   * - ``latency_modes_drift``
     - 3
     - 5, and a longest hop of 6 with balanced cost selection and with XYZ
       (5 in the other modes)
     - 2 to 3
     - 28

.. list-table:: Zero-load latency at 4x4x4 (``make test``, mesh ``latency_modes``; ``make test-full``, mesh ``latency_modes_half``)
   :header-rows: 1
   :widths: 28 14 14 16 12 16

   * - Mode
     - Hop in x
     - Hop in y
     - Hop in z, per hop and longest
     - NI
     - Far corner (node 63)
   * - Requirement
     - 3 or fewer
     - 3 or fewer
     - 6 or fewer
     - 4 or fewer
     - 47 or fewer
   * - Balanced, cost selection
     - 3
     - 3
     - 5 and 5
     - 2 to 3
     - 41
   * - Balanced, buffer-level selection
     - 3
     - 3
     - 5 and 5
     - 2 to 3
     - 41
   * - Conventional, cost selection
     - 3
     - 3
     - 5 and 5
     - 2 to 3
     - 41
   * - Conventional, buffer-level selection
     - 3
     - 3
     - 5 and 5
     - 2 to 3
     - 41
   * - XYZ
     - 3
     - 3
     - 5 and 5
     - 2 to 3
     - 41
   * - Every mode, every bond at half a cycle
     - 3
     - 3
     - 5 and 5
     - 2 to 3
     - 40

Every figure in both tables was measured on the present RTL. The longest
single hop equals the figure per hop in every axis and mode except under
drift at 2x2x4, where one vertical hop took 6 cycles.

Sustained load and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``saturation`` scenario of the mesh testbench measures throughput
(item A2). Every initiator model (``bn_axi_init``) has an open-loop mode, which
the scenario turns on through the model's ``load_*`` variables. In that mode
each node creates transactions by a Bernoulli process on its own fixed seed.
In every cycle of its tier clock it creates one transaction with probability
L / 7, where L is the offered load in flits per cycle per node and 7 is the
mean number of flits per transaction. Creation never waits for the network.
A new transaction joins the model's source queue, which has no bound, and its
latency runs from the cycle it was created to the last R beat or the B
response at the initiator port, so time spent queued at the source counts.

The transactions are made as follows:

* One in four is a write and the rest are reads (3:1).
* Each is an INCR burst of 1 to 4 whole 64-byte lines (2, 4, 6 or 8 beats of
  256 bits, equally likely), aligned to 256 bytes in the first 4 KB of the
  target slice, with one of 16 IDs.
* A read costs a 1-flit request and a response of a head and one flit per
  beat. A write costs a head and one flit per beat and a 1-flit response.
  Both come to 2 + beats flits, 7 on average, and these are the flits that
  the offered and accepted loads count.

.. list-table:: Destination patterns
   :header-rows: 1
   :widths: 16 84

   * - Pattern
     - Destination of each transaction
   * - uniform
     - Any of the other 63 nodes, equally likely
   * - transpose
     - Node (x, y, z) always sends to (3 - x, 3 - y, 3 - z). This is the
       transpose of the routing paper ("Plane-Balanced and Deadlock-Free
       Adaptive Routing for 3D Networks-on-Chip", section 4), which maps
       (i, j, k) to (Nx - i, Ny - j, Nz - k), with coordinates counted from
       0. No node sends to itself. At 2x2x4 the mapping is
       (1 - x, 1 - y, 3 - z).
   * - hotspot
     - With probability 20 % one of the four central tiles of the top tier
       (x and y of 1 or 2, z = 3), each equally likely, so each receives an
       extra 5 % of the traffic as in the paper. Otherwise any of the other
       63 nodes. A hotspot tile sends its hot share to the other three. At
       2x2x4 the hotspot is the whole top tier.

The sweep runs as follows for each pattern and mode:

1. Zero-load latency is the mean over 64 single transactions from randomly
   chosen sources, each created only after the previous one completed.
2. Each load step runs the generators for 500 cycles of warm-up and a
   1,000-cycle measurement window. Transactions created in the window are
   measured. The load stays on until all of them have completed, or for at
   most 4,000 cycles, and a transaction still open then is counted at its
   age at that point, so the mean is a lower bound. The sources then stop
   and the network must empty before the next step.
3. The offered load of a step is the flits created in the window, and the
   accepted throughput is the flits of the transactions that completed in
   the window, both per cycle per node.
4. The sweep stops at the first step whose mean latency reaches three times
   zero-load. The saturation load is interpolated linearly between that step
   and the step before it (zero-load latency at load 0 stands before the
   first step). When no step reaches it, the table shows the last load with
   ``>``.

The slices answer after 1 to 8 cycles and no ready signal is stalled, so the
models do not limit throughput. The scoreboard and every assertion stay on.
``+sat_modes`` lists the modes to sweep, and ``all`` takes five of them in
this order: balanced odd-even routing with cost selection (the reset mode),
balanced with buffer-level selection, conventional odd-even with cost
selection, conventional with buffer-level selection, and XYZ. Before each
mode other than the first, ``set_mode_all`` writes ``MODE`` in every tier.
``both`` takes the first and the fourth. The run prints one table with the
pattern, the routing function and the selection in separate columns, the
zero-load latency, the saturation load and the largest accepted throughput.
``+sat_cost_cfg`` writes another value into ``COST_CFG`` in every tier before
the first sweep.

In the same runs a monitor bound into every router (``bn_sat_mon``, in the
tile library of the mesh testbenches) counts over each measurement window,
and the run prints its figures for the last step below saturation and for
the first step at or above it:

.. list-table:: Router monitor figures
   :header-rows: 1
   :widths: 22 78

   * - Figure
     - Meaning
   * - choice
     - Share of adaptive heads (not ordered, not XYZ) whose admissible set
       has more than one output
   * - stale
     - Share of those heads whose rank missed a change of a neighbor copy on
       a minimal axis toward the destination. The rank written in cycle t
       reflects the copies held in cycle t - 2.
   * - lag (mean, p90, max)
     - For a stale rank, the cycles from the oldest change it missed to the
       selection
   * - diffs
     - Share of heads with a choice, in cost selection, whose output differs
       from the one that the copies held in the same cycle would give
   * - c
     - Mean and largest routed-flit count over router cycles, and the share
       of router cycles at ``COST_CLAMP``
   * - sent
     - Mean, 90th percentile and largest cost value on the sideband, and the
       share at 254
   * - link use
     - Flits per directed link and cycle for each plane and axis. For z it
       counts the Up and Down links that leave the plane.

The monitor passes its counts to the testbench through DPI-C
(``bn_sat_mon.cpp``), because the tile library is a separate model. A sweep in
an adaptive mode fails if the monitors saw no adaptive head.

A run fails when the scoreboard or a check fails, when the first step does
not carry its load (every measured transaction completed and the accepted
throughput within 20 % of the offered load), or when the network does not
empty after a step. On the 4x4x4 mesh it also fails when uniform traffic in
balanced mode with cost selection saturates below 0.30 flits/cycle/node. A
pattern on which balanced mode saturates below conventional mode is printed
as a ``sat LOSS`` line and listed in the known issues, and the run does not
fail for it.

``make saturation`` runs ``dv/top/mesh/tests_sat.txt`` on the 4x4x4 mesh,
one run per pattern and seed with all five modes (seeds 71 to 73 and 91 to
93), and ``dv/top/mesh_small/tests_sat.txt`` on the 2x2x4 mesh. It then
prints, for each mesh, the saturation load and the zero-load latency with
one row per routing function and selection and one column per pattern,
giving each seed's value and the spread between seeds. It also prints
balanced routing with cost selection against conventional routing with
buffer-level selection for each pattern and seed, and the monitor and link
tables. The target fails when a run fails, or when a mode and pattern that
a run was asked for has no row in a table or a row does not parse. These
variables change what it runs:

.. list-table:: ``make saturation`` variables
   :header-rows: 1
   :widths: 22 78

   * - Variable
     - Effect
   * - ``TESTS``
     - Picks testbenches or lines, as for ``make test`` (``mesh``,
       ``mesh_small``, ``mesh/sat_hotspot_seed93``)
   * - ``SAT_SPLIT=1``
     - Runs each mode of a line in a process of its own, named after the
       line and the mode (``sat_uniform_balanced_cost``), ``JOBS`` at a time
   * - ``SAT_MODES``
     - Sweeps only the modes given (``balanced/cost,conventional/buffer``)
       in place of the line's ``+sat_modes``
   * - ``SAT_BUILD=0``
     - Uses the testbench already built in ``BUILD_DIR`` instead of
       building it again

A split run gives the same figures as a run of the binary started by hand
with the same arguments, because the test name does not enter the seeds.
In a run of all five modes in one process, every mode after the first
takes the generators' and the test's random sources where the mode before
it left them, so its figures can differ from the split run by about the
spread between seeds.

On every landing, ``mesh_small sat_smoke`` runs a two-step uniform sweep in
both modes and ``mesh_small sat_smoke_patterns`` one step of each pattern in
balanced mode. They check the generator and the sweep only, because the
0.30 target belongs to the 4x4x4 mesh.

.. list-table:: Saturation, 2x2x4 mesh (``TESTS=mesh_small make saturation``, seeds 81 to 83)
   :header-rows: 1
   :widths: 16 28 18 20 18

   * - Pattern
     - Mode
     - Zero-load latency (cycles)
     - Saturation load (flits/cycle/node)
     - Largest accepted (flits/cycle/node)
   * - uniform
     - balanced, cost selection
     - 48.4
     - 0.653
     - 0.618
   * - uniform
     - conventional, buffer level
     - 50.2
     - 0.668
     - 0.675
   * - transpose
     - balanced, cost selection
     - 61.9
     - 0.438
     - 0.434
   * - transpose
     - conventional, buffer level
     - 61.9
     - 0.453
     - 0.431
   * - hotspot
     - balanced, cost selection
     - 50.7
     - 0.615
     - 0.598
   * - hotspot
     - conventional, buffer level
     - 50.5
     - 0.617
     - 0.642

The 2x2x4 runs use a 3,000-cycle window and 128 zero-load samples, because
the mesh has a quarter of the nodes. The largest accepted throughput is taken
over the steps that ran, and a sweep stops at the step that saturates, so it
is not comparable between modes. The same uniform sweep on seeds 91 and 92
gave 0.627 and 0.625 in balanced mode and 0.673 and 0.700 in conventional
mode. Balanced mode with cost selection saturated below conventional mode
with buffer-level selection in every run, by 2 % to 11 % under uniform
traffic (three seeds), 3 % under transpose and less than 1 % under hotspot, and
this is on the known-issues list. The 0.30 target applies to the 4x4x4 mesh
only.

The 2x2x4 table comes from the lists as they were when ``make saturation``
swept two modes, with steps from 0.10 (0.05 under hotspot). On every
landing, ``mesh sat_uniform_target`` measures balanced mode with cost
selection at 0.20 and 0.30 flits/cycle/node under uniform traffic and fails
if it saturates at or below 0.30. The 4x4x4 figures follow.

Routing against selection, 4x4x4 mesh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each figure in this section comes from one run per mode, pattern and seed of
the 4x4x4 binary that ``make saturation`` builds, started with the arguments
of ``dv/top/mesh/tests_sat.txt`` and a single mode in ``+sat_modes``, three
processes at a time. ``SAT_SPLIT=1 make saturation`` runs the same
processes, and ``SAT_SPLIT=1 SAT_BUILD=0 SAT_MODES=xyz
TESTS=mesh/sat_hotspot make saturation`` gave the figures of the hand run of
that cell to the last digit. The steps are those of the list (0.35, 0.42,
0.46, 0.50, 0.54, 0.58, 0.62 and 0.68 under uniform traffic, 0.15, 0.19,
0.22, 0.25, 0.28, 0.32 and 0.36 under transpose, 0.22, 0.28, 0.31, 0.34,
0.37, 0.40 and 0.45 under hotspot). The first seeds are 71 to 73 and the
second seeds 91 to 93, one per pattern.

The second-seed runs, and the first-seed runs of conventional routing with
cost selection and of XYZ under transpose and hotspot traffic, were made on
the tree of commit 3848406. The other first-seed figures were measured on an
earlier tree with the same lists. Seven of them were run again on commit
3848406 (balanced routing with cost selection and conventional routing with
buffer-level selection under every pattern, and conventional routing with
cost selection under uniform traffic) and gave the same figures to the last
digit.

.. list-table:: Saturation load in flits/cycle/node, 4x4x4 mesh (first seed, second seed)
   :header-rows: 1
   :widths: 16 16 22 23 23

   * - Routing
     - Selection
     - Uniform (71, 91)
     - Transpose (72, 92)
     - Hotspot (73, 93)
   * - balanced
     - cost
     - 0.483, 0.485
     - 0.221, 0.221
     - 0.309, 0.345
   * - balanced
     - buffer level
     - 0.546, 0.541
     - 0.218, 0.211
     - 0.309, 0.341
   * - conventional
     - buffer level
     - 0.551, 0.550
     - 0.228, 0.228
     - 0.376, 0.348
   * - conventional
     - cost
     - 0.500, 0.501
     - 0.228, 0.229
     - 0.308, 0.346
   * - XYZ
     - fixed pick
     - 0.638, 0.640
     - above 0.360, above 0.360
     - 0.302, 0.325

Zero-load latency was 56.2 to 59.0 cycles under uniform traffic, 72.1 to
73.4 under transpose and 57.5 to 61.0 under hotspot. It is the mean of 64
transactions, so it moves by a few cycles between seeds. Each process took 7
to 18 minutes on the shared machine at load averages of 13 to 24 (148 to 352
s of CPU time, at most 113 MB).

Between the two seeds a cell moved by 0.005 at most under uniform traffic
and by 0.007 at most under transpose, but by 0.023 to 0.038 under hotspot
traffic.

Under uniform traffic the loss comes from the selection, on both seeds. With
buffer-level selection, balanced and conventional routing saturate within
0.010 of each other, and cost selection takes about 0.06 from balanced
routing and 0.05 from conventional routing. XYZ saturates above every
adaptive mode.

Under transpose traffic the adaptive modes saturate at 0.211 to 0.229 on
both seeds, while XYZ carried the last step of the list (0.36) on both seeds
without reaching three times zero-load. No cause is claimed for that
difference here. Balanced routing falls behind its offered load earlier than
the interpolated figures suggest. On seed 92 at 0.19 it accepted 0.177 of
about 0.196 with either selection, at a mean latency of 199 and 206 cycles,
while conventional routing accepted 0.191 and 0.193 at 123 and 101 cycles.
With cost selection its latency then stays just under three times zero-load
at 0.22 and passes it only at 0.25. At the step below saturation the
in-plane links of no tier carry more than 0.45 flits per link and cycle on
average in the adaptive modes, and those of tier 3 carry 0.15 to 0.23,
against 0.46 to 0.50 in every tier under XYZ at 0.36.

Under hotspot traffic every mode is held near the load at which the Local
port of a hot tile is full. A hot tile answers 4 x L / 7 transactions per
cycle at offered load L, with 4.75 flits on average going out for each (a
6-flit read response three times in four, a 1-flit write response
otherwise), and it sends 2.25 x L / 7 request flits of its own. That comes
to about 3.04 x L flits per cycle through one Local port, which is full at
an offered load of 0.33. The largest accepted throughput was 0.281 to 0.355
in every hotspot run on commit 3848406, and the order of the modes changes
between seeds. Balanced routing with cost selection saturated 0.067 below
conventional routing with buffer-level selection on seed 73 and 0.003 below
it on seed 93. The saturation load is where the mean latency triples, and
only about a quarter of the transactions go to a hot tile, so it can lie
above 0.33.

.. list-table:: Router monitor at the last step below saturation, uniform traffic, seed 91, 4x4x4 mesh
   :header-rows: 1
   :widths: 24 8 10 10 14 12 22

   * - Mode
     - Step
     - Choice
     - Stale
     - Lag mean, max (cycles)
     - c at ``COST_CLAMP``
     - Sent cost mean, p90, max
   * - balanced, cost
     - 0.46
     - 0.308
     - 0.288
     - 18.0, 64
     - 84 %
     - 67.8, 100, 150
   * - balanced, buffer level
     - 0.54
     - 0.262
     -
     -
     - 91 %
     - 75.6, 112, 153
   * - conventional, buffer level
     - 0.54
     - 0.253
     -
     -
     - 92 %
     - 76.3, 113, 153
   * - conventional, cost
     - 0.50
     - 0.298
     - 0.224
     - 17.6, 64
     - 85 %
     - 69.5, 102, 153
   * - XYZ
     - 0.62
     - 0
     -
     -
     - 98 %
     - 78.1, 118, 153

Stale ranks and their lag are given for cost selection, the only mode that
uses the rank. Under transpose and hotspot traffic (seeds 72, 73, 92 and 93)
at the same step, 0.24 to 0.38 of the adaptive heads have a choice, 0.55 to
0.69 of the ranks with a choice are stale in cost selection with a mean lag
of 21.8 to 24.8 cycles, and the count sits at the clamp in 38 % to 59 % of
router cycles. The largest lag was 63 or 64 cycles in every adaptive run,
about the 64 cycles the cost network takes to send every entry once. The
routed-flit count never passes ``COST_CLAMP`` (16). The largest cost sent
was 150 to 153 under uniform traffic (9 hops of 16 + 1 is 153) and 105 to
153 under the other patterns, and no monitored window saw a cost of 254.

.. list-table:: Link use at the last step below saturation, uniform traffic, seed 91, 4x4x4 mesh (flits per directed link and cycle, x, y and z)
   :header-rows: 1
   :widths: 22 8 14 14 14 14 14

   * - Mode
     - Step
     - Tier 0
     - Tier 1
     - Tier 2
     - Tier 3
     - Mesh
   * - balanced, cost
     - 0.46
     - 0.45 0.44 0.34
     - 0.33 0.36 0.40
     - 0.51 0.51 0.40
     - 0.23 0.24 0.36
     - 0.38 0.39 0.38
   * - balanced, buffer level
     - 0.54
     - 0.48 0.47 0.41
     - 0.49 0.50 0.46
     - 0.46 0.45 0.46
     - 0.33 0.33 0.42
     - 0.44 0.43 0.44
   * - conventional, buffer level
     - 0.54
     - 0.48 0.47 0.41
     - 0.52 0.52 0.47
     - 0.45 0.41 0.47
     - 0.34 0.34 0.43
     - 0.45 0.44 0.45
   * - conventional, cost
     - 0.50
     - 0.47 0.49 0.37
     - 0.33 0.36 0.41
     - 0.54 0.50 0.39
     - 0.24 0.24 0.35
     - 0.40 0.40 0.39
   * - XYZ
     - 0.62
     - 0.53 0.54 0.48
     - 0.50 0.48 0.55
     - 0.52 0.52 0.54
     - 0.51 0.52 0.48
     - 0.52 0.52 0.52

The z figure of a tier counts the Up and Down links that leave it, and the
mesh figure weighs each tier by its links. Under uniform traffic tiers 1 and
2 are mirror images of each other. With buffer-level selection their
in-plane links carry 0.41 to 0.52, but with cost selection, in balanced and
conventional routing alike, those of tier 2 carry 0.50 to 0.54 and those of
tier 1 only 0.33 to 0.36. Near saturation the count sits at the clamp in
about 85 % of router cycles, so the tables tie and ties go to the fixed pick
(x before y before z). Rule 3 applies in both routing functions, and with
the fixed pick it places the in-plane hops between neighboring tiers as
follows. A packet from tier 1 to tier 0 must descend before it moves in the
plane, because an odd plane forbids in-plane travel that turns Down. A
packet from tier 0 to tier 1 moves in tier 0 first, because x and y come
before Up. Tier 0 therefore carries the in-plane hops between tiers 0 and 1
in both directions. Tier 2 likewise carries them between tiers 2 and 3, and
between tiers 1 and 2 it carries the downward ones, while an upward packet
must finish its in-plane hops before it enters an even plane from below.
Tier 3 carries only its own traffic in the plane.

``COST_CFG`` 0x0001_1B03 (decay shift 3, clamp 27, written through
``+sat_cost_cfg``) was measured on the earlier tree under uniform traffic on
seed 71. It brought the clamped share down to 8 % and evened the tiers out,
but the saturation load stayed at 0.485 against 0.483, while the share of
stale ranks rose from 22 % to 79 %. The clamp alone therefore does not
explain the loss, and the reset values are unchanged.

Cost table candidates, 4x4x4 mesh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three changes to the cost network were built in scratch copies of the tree
of commit 3848406 and measured with the same lists, one mode per process.
None of them is in the RTL.

* A, neighbor-first recomputation. Entries marked by a neighbor's new value
  are recomputed before those marked by a change of the router's own count.
* B, a rank lane per link. When a neighbor's entry arrives for a
  destination it lies toward, the copies of the other admissible axes for
  that destination are read a cycle later, compared, and the rank written,
  so a rank never waits behind the own-count sweep. It adds twelve 64:1
  reads of 8 bits and a rank table with six write ports, about a fifth of
  the unit's cells by estimate (not synthesized).
* DR-16, a table per arrival port. Seven cost units per router, one per
  input port, each computing the advertised value with that port's
  admissible set and sending it on that port, and the Local one supplying
  the ranks.

.. list-table:: Saturation load of the cost table candidates in flits/cycle/node, 4x4x4 mesh
   :header-rows: 1
   :widths: 22 14 10 14 13 13 14

   * - Mode
     - Pattern
     - Seed
     - Commit 3848406
     - A
     - B
     - DR-16
   * - balanced, cost
     - uniform
     - 71
     - 0.483
     - 0.477
     - 0.501
     - 0.483
   * - balanced, cost
     - uniform
     - 91
     - 0.485
     - 0.487
     - 0.483
     - 0.482
   * - balanced, cost
     - transpose
     - 72
     - 0.221
     - 0.226
     - 0.217
     - not run
   * - balanced, cost
     - transpose
     - 92
     - 0.221
     - not run
     - 0.213
     - not run
   * - balanced, cost
     - hotspot
     - 73
     - 0.309
     - 0.374
     - 0.372
     - not run
   * - balanced, cost
     - hotspot
     - 93
     - 0.345
     - not run
     - 0.345
     - not run
   * - conventional, cost
     - uniform
     - 71
     - 0.500
     - 0.473
     - 0.479
     - not run
   * - conventional, cost
     - uniform
     - 91
     - 0.501
     - not run
     - 0.498
     - not run
   * - conventional, cost
     - transpose
     - 72
     - 0.228
     - not run
     - 0.231
     - not run
   * - conventional, cost
     - transpose
     - 92
     - 0.229
     - not run
     - 0.236
     - not run
   * - conventional, cost
     - hotspot
     - 73
     - 0.308
     - not run
     - 0.372
     - not run
   * - conventional, cost
     - hotspot
     - 93
     - 0.346
     - not run
     - 0.343
     - not run

At the steps next to saturation, 0.20 to 0.69 of the ranks with a choice are
stale on commit 3848406, with a mean lag of 17 to 25 cycles and a largest
lag of 64. A cut that to 0.03 to 0.12 (lag at most 26 cycles) and B to 0.04
to 0.11 (lag at most 2 cycles), and DR-16 left it at 0.24 to 0.26.

B removes stale ranks almost completely, yet under uniform traffic it
saturates within the list's steps of commit 3848406 in both cost modes. Rank
age is therefore not the cause of the uniform loss, and neither is the
arrival port, because DR-16 moved nothing. B gained about 0.063 under hotspot
traffic on seed 73 in both modes and nothing on seed 93, which is within the
hotspot spread between seeds. Its list figures fell by 0.004 and 0.008 under
transpose (balanced, cost) and by 0.021 under uniform traffic (conventional,
cost, seed 71). Swept again in steps of 0.01 and 0.02 with commit 3848406's
binary beside it, those two cells gave 0.215 against 0.216 and 0.503
against 0.500, so the drops are artifacts of the list's coarse steps, but
the figures of the list decide whether a change is kept and B is not in the
RTL. A lost 0.006 and 0.027 under uniform traffic and is not in the RTL
either.

With B, ``cost_convergence`` converged in 118 cycles (bound 576),
``cost_saturation`` reached 254 and recovered in 67 cycles, and
``latency_modes`` measured 3 cycles per horizontal hop in every mode, on the
4x4x4 mesh. The cost and router unit tests passed with B, and so did two
unit tests written for it that expect a rank 5 cycles after its entry while
the own-count sweep is busy. Commit 3848406 misses that in 15 to 26 lookups
per round, which the specification allows, because it gives the 5-cycle
figure for an otherwise idle router only. The ``mesh_small`` list and ``random_fill`` were not
run with B.

Routing against selection, 2x2x4 mesh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs use the ``mesh_small`` binary that ``make saturation`` builds,
started by hand with the ``sat_uniform`` arguments of
``dv/top/mesh_small/tests_sat.txt`` except for the steps (0.50, 0.60, 0.65,
0.70, 0.75, 0.80 and 0.90), a 1,500-cycle window and 64 zero-load samples.
Each saturation load is interpolated as in the sweep. The first three modes
ran in one process, which stopped in the fourth when the flow checker's
16-bit flit counts wrapped (they are 32 bits wide now), so their loads are
interpolated from the steps it printed. The last two rows come from a later
build of the same design. No run was repeated, so the spread between runs of
one design is not known.

.. list-table:: Uniform traffic, seed 81, 2x2x4 mesh
   :header-rows: 1
   :widths: 22 20 20 38

   * - Routing
     - Selection
     - Saturation (flits/cycle/node)
     - Monitor figures near saturation (0.65)
   * - balanced
     - cost
     - 0.655
     - c at the clamp in 90 % of router cycles, stale rank 7 %
   * - balanced
     - buffer level
     - 0.702
     -
   * - conventional
     - buffer level
     - 0.671
     -
   * - conventional
     - cost
     - 0.660
     -
   * - XYZ
     - fixed pick
     - 0.659
     -

.. list-table:: Transpose (seed 82) and hotspot (seed 83), 2x2x4 mesh
   :header-rows: 1
   :widths: 22 20 29 29

   * - Routing
     - Selection
     - Transpose saturation
     - Hotspot saturation
   * - balanced
     - cost
     - 0.464
     - 0.615
   * - balanced
     - buffer level
     - 0.466
     - 0.649
   * - conventional
     - buffer level
     - 0.469
     - 0.661

The transpose steps were 0.35 to 0.55 and the hotspot steps 0.45 to 0.80,
with the other arguments as above. With buffer-level selection, balanced
routing saturates above conventional routing under uniform traffic (0.702
against 0.671) and below it under hotspot traffic (0.649 against 0.661).
Cost selection loses 0.047 and 0.034 against buffer-level selection on
balanced routing under those two patterns, so most of the loss comes from
the selection. Under transpose the three agree within 0.005. Balanced and
conventional routing with cost selection and XYZ saturate within 0.005 of
each other under uniform traffic. In every run of balanced routing with
cost selection below, the vertical links carry 0.50 to 0.62 flits per link
and cycle near saturation, against 0.13 to 0.56 in the planes, so this mesh
is limited by its vertical links.

.. list-table:: Cost selection candidates, balanced routing, uniform traffic, seed 81, 2x2x4 mesh
   :header-rows: 1
   :widths: 34 14 52

   * - Design or setting
     - Saturation
     - Monitor figures at 0.60
   * - As built (``COST_CFG`` 0x0001_1004)
     - 0.655
     - c at the clamp 86 %, stale rank 14 %, lag 3.2 cycles (max 16),
       choice differs 7 %
   * - ``COST_CFG`` 0x0001_1B03 (shift 3, clamp 27)
     - 0.653
     - c at the clamp 3 %, stale rank 74 %, lag 6.1 (max 16), differs 20 %
   * - Neighbor-marked entries recomputed first
     - 0.655
     - c at the clamp 86 %, stale rank 7 %, lag 0.9 (max 4), differs 4 %
   * - Both of the above
     - 0.657
     - c at the clamp 3 %, stale rank 21 %, lag 1.3 (max 6), differs 5 %
   * - One table per arrival port (review finding DR-16)
     - 0.653
     - c at the clamp 86 %, stale rank 13 %, lag 2.9 (max 16), differs 6 %

The shift and clamp were set through ``+sat_cost_cfg``. The other rows
were built in scratch copies of the tree, which are not part of the project.
The copy for DR-16 keeps one V table for each arrival port, computed from
the admissible set of a packet that enters through that port, and sends each
neighbor the table for packets that arrive from it. The same copy under
transpose traffic (seed 82, steps 0.35 to 0.55) saturated at 0.452, against
0.464 as built with the same arguments.

The clamp changes where the traffic goes even though it does not move the
saturation load. At 0.65 with the reset settings, the in-plane links of
plane 2 carry 0.56 flits per link and cycle and those of plane 3 carry 0.15
(in both copies that keep the reset settings). That is what clamped tables
give, because they tie and ties go to the fixed pick. With shift 3 and clamp 27 the same links
carry 0.38 and 0.26.

Registers and run-time modes (dv/top/mesh_small, dv/unit/regs)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register tests drive each tier's APB port through ``bn_apb_driver``, and
``bn_apb_chk`` checks the handshake on every tier in every mesh run: setup
before access, control stable through the transfer, no wait state, PSLVERR
with 0 for every read that fails and for every transfer while the tier's
reset pin has been low for four cycles, and ``prdata`` and ``pslverr`` at 0
outside an access phase. Expected register values come from the register
map package ``bn_csr_map_pkg``, which is written from the Interface
Specification. Expected counts come from the testbench. It accounts every
request accepted at an initiator port: an unmapped request adds one DECERR
to its tier, and a mapped one adds its request and response flits to every
router of both minimal paths (request flits are 1 for a read and len+2 for
a write, response flits the reverse). Every minimal path visits the same
number of routers, so the sum of ``ROUTED_FLITS`` over the network is exact
in every mode, and in XYZ mode each router's own count is exact.

Scenario tasks for other groups are in ``tb_mesh_apb.svh``: ``apb_write``,
``apb_write_strb``, ``apb_read``, ``apb_write_ok``, ``apb_read_ok``,
``wait_all_held_idle`` and ``set_mode_all(route, sel)``, which runs the
mode-change procedure of the Interface Specification.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - Checks
     - Items
   * - regs ``regs_header``
     - Compiles ``include/bn_noc_regs.h`` with gcc as C99 with warnings as
       errors, dumps every offset, field, mask and reset value, and compares
       them with ``bn_csr_map_pkg``. A missing, extra or moved value fails.
     - Registers
   * - regs ``regs_access``
     - ``bn_csr`` at 4x4 (tier 1) and 2x2 (tier 3) at its ports: every one
       of the 1,024 words read against the map (the 2x2 block answers
       PSLVERR for routers 4 to 15), ones and a pattern in every writable
       register, refused writes to every undefined and read-only offset,
       misaligned and partial-strobe transfers, ``ROUTE`` = 3 and a
       ``MODE`` write without ``ALL_HELD_IDLE``. Transfers in reset, a
       write whose access phase is the first cycle after ``rst_n`` and a
       read in the first cycle after ``por_n``.
     - R
   * - regs ``regs_counters``
     - ``STATUS`` for all 32 input combinations, ``PWR_STATE``, and every
       event counter against a count kept by the testbench over four rounds
       of random events, with clears and a tier reset.
     - R
   * - regs ``regs_mode``
     - The mode merge at the block's ports: the reset value taken on
       leaving recovery, adoption of an offered route with ``SEL`` kept,
       a written mode, and no change by a later offer in each case, then
       the configuration outputs against the registers.
     - R, DR-06
   * - mesh_small ``csr_access``
     - Reset values in every tier, every undefined offset (including the
       per-router offsets beyond the tier's routers), misaligned and
       partial-strobe transfers, writes to read-only registers, every field
       of the writable registers with four patterns, ``HOLD`` and
       ``STATUS`` in one and in every tier, every legal ``MODE`` value,
       ``ROUTE`` = 3, a ``MODE`` write with no tier, all but one tier, and
       every tier held while a write waits at a slice. Counters after XYZ
       traffic and directed unmapped requests, refused partial clears, and
       clears. Then ``rst_n`` and ``por_n`` of one tier and of every tier,
       each with transfers in reset, ``STATUS.RECOVER`` in the other
       tiers, back-to-back writes from the first edge after the reset, and
       the sticky and plain registers afterwards.
     - R, DR-06, DR-07
   * - mesh_small ``csr_counters_<mode>_<sel>``
     - Random traffic in each of the six combinations of routing and
       selection mode, set by the mode-change procedure. ``ROUTED_FLITS``
       (per router in XYZ, the sum in every mode), ``DECERR_COUNT``,
       ``POISON_COUNT`` and ``STALE_COUNT`` at 0, ``SLEEP_CYCLES`` within
       the cycles since its clear.
     - A1
   * - mesh_small ``csr_mode_change``
     - A ``MODE`` write under traffic without the hold is refused and
       changes nothing. Then six mode changes under traffic, one for every
       ordered pair of routing modes with alternating selection, and the
       scoreboard checks every transaction.
     - DR-07
   * - mesh_small ``csr_mode_merge_por_1``, ``csr_mode_merge_por_3``,
       ``csr_mode_merge_rst_2``
     - A lone ``por_n`` (or ``rst_n``) of one tier in mid-traffic while the
       others run a mode other than the reset value. The reset tier sends
       only 3 or the running route over the bond, takes the running route
       (and cost selection after ``por_n``), and traffic stays correct.
     - R, DR-06
   * - mesh_small ``csr_mode_reset_mid``
     - ``rst_n`` of one tier after ``MODE`` is written in the tiers below it
       but not in it. ``HOLD`` clears, ``MODE`` is kept, ``STATUS.MODE_HOLD``
       is set, and repeating the procedure completes the change.
     - R, DR-07
   * - mesh_small ``csr_stale_src``, ``csr_stale_mid``
     - A read response held at its slice across ``rst_n`` of the source
       tier or of a tier on the path adds exactly 1 to the source tier's
       ``STALE_COUNT``, and no ``POISON_COUNT`` changes.
     - R

Counter wrap at 2^32 is not reached in simulation, because a write can only
clear a counter and no run lasts long enough. ``POISON_COUNT`` is checked to
be 0 only in runs without a reset, because the testbench cannot see which
packets a link cut.

Other top-level testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Testbench and test
     - Checks
     - Items
   * - noc ``noc_smoke``
     - A short random mix through ``bn_noc``
     - A1
   * - noc_elab ``noc_elab_2x2x2``, noc_elab_z4 ``noc_elab_2x2x4``
     - The network at 2x2x2 and 2x2x4 with directed writes and reads
       between nodes
     - A1
   * - noc_elab ``first_cycle_2x2x2_phase0``, ``first_cycle_2x2x2_phase3``,
       noc_elab_z4 ``first_cycle_2x2x4_phase0``, ``first_cycle_2x2x4_phase2``,
       ``first_cycle_2x2x4_half``
     - Requests presented in the first cycle after power-on and after each
       tier's ``rst_n``, at several tier phases
     - R
   * - noc_elab_full ``noc_elab_4x4x4``
     - The network at full size with directed writes and reads. It is listed
       for ``make test-full`` only, with the ``mesh`` runs at full size.
     - A1
   * - axi_chk ``reset_idle``
     - Self-test of the AXI port checker: readies in the first cycle after
       reset pass, a ready held high in reset is flagged
     - R

Bound checkers at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every build that contains routers binds the same checkers: ``bn_flow_chk``
to every ``bn_router`` (section Formal proofs), the tile's own link and
handshake checkers to every ``bn_tile``, and ``bn_tier_link_chk`` to every
``bn_tier``. The last is bound by ``rtl/chk/bn_flow_binds.sv`` and judges
each horizontal link from the nets between the two tiles, with one
``bn_tier_link_pair_chk`` per pair of neighbors. Each direction gets a
``bn_link_chk`` (credits and packets, restarted while the sender's ``alive``
or the receiver's ``ready`` is low) and a ``bn_hold_chk`` for the sleep and
hold rules:

* ``hold`` rises only after the far ``sleep`` has risen and falls only
  after it has fallen, and nothing is sent while ``hold`` is 1 (P2).
* ``sleep`` rises only while the far ``hold`` reads 0 and falls only while
  it reads 1 (P3).
* No credit is returned to a router whose ``alive`` has been low for two
  cycles.

In the ``mesh`` and ``mesh_small`` builds the tier is built around the tile
library, so these checkers are compiled into the testbench, and the tile's
own checkers into the library.

Each flow checker counts the link-down and power-off events that reach its
rules in one table for the whole run, through the DPI-C functions in
``dv/common/bn_chk_count.cpp``. A table inside the checker would not do,
because the tile library and the testbench around it are separate models.
At the end of every mesh run the testbench prints one line per rule
(``flow checker: <rule> reached N times``), and a run that names rules in
``+flow_rules`` fails a check for each of them that was never reached.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Count
     - Event
   * - ``no_flit_down``
     - A receiver's ``ready`` falls on a horizontal or Local output while the
       router runs
   * - ``no_credit_down``
     - A sender's ``alive`` falls on a horizontal or Local input while the
       router runs
   * - ``off_out_home``, ``off_in_home``
     - A horizontal neighbor's ``ready`` or ``alive`` falls while it reads
       ``sleep`` = 1 and the router runs (a power-off)
   * - ``reset_while_draining``
     - The tier's link reset begins (``ready`` falls on Up or Down) while a
       horizontal link is up, its neighbor reads ``sleep`` = 1 and the
       router's own ``sleep`` is not answered
   * - ``vert_off``
     - ``alive`` falls on Up or Down while the neighbor reads ``sleep`` = 1
       and the link stays ready, after 5 router cycles with ``sleep`` = 1
       and the session up or with the router idle (a vertical neighbor's
       power-off, or a reset of its tier)

The ``mesh_small`` power-off runs and the review runs that power routers off
name the four power-off rules of ``bn_flow_chk`` and ``vert_off``.
``drain_abort_writes`` names only ``vert_off``, and ``dr17_woken_pick``
and the reset runs name none. In the reset runs no horizontal link fell
while its router ran (every count was 0), because a tier reset takes the
horizontal links down with the routers of the tier.

``reset_while_draining`` names ``reset_while_draining`` and ``vert_off``. It
sets ``OFF_THRESHOLD`` to 800 and ``COST_CFG.CLAMP`` to 0 in tier 1 only.
With the clamp at 0 a router's own traffic changes no cost entry, so node
4's East and North neighbors (nodes 5 and 6) can read their own slices
every 200 cycles and stay awake without sending node 4 anything. Each trial
waits until node 4 is Off, wakes the two neighbors and then node 4 with
reads of their own slices, and lets node 4 idle into its drain. A
calibration trial finds the cycle in which node 4 raises ``sleep`` on the
bond (818 cycles after its read ends) and checks that both neighbors are
awake then. Tier 1 is then reset on each of 24 cycles around that edge, the
clamp is set back to its reset value, and traffic runs on every initiator.
A probe of the nets between the tiles, in a scratch build of this run,
showed node 4 abort its drain within four cycles whenever the link reset
began while it drained, so it was never draining when the router reset
followed ``RST_LEAD`` cycles later. That is why the checker counts the
start of the link reset. Nodes 5 and 6 together counted 12 such starts
over the 24 resets.

The counts below are from one ``make test`` run of the ``mesh_small`` list
(``TESTS=mesh_small``, 92 passed). The ``vert_off`` names were added to the
``+flow_rules`` of the runs after that run, from its counts, and the 22
lines that name it were run again on the same build and passed with the
same counts. The 4x4x4 lists were not run with the checker in this form. In every run each
horizontal power-off was seen on the output and on the input of the same
link in one cycle, so the four power-off counts were equal.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run (``mesh_small``)
     - Each power-off rule
     - ``reset_while_draining``
     - ``vert_off``
   * - ``pwr_wake_off``
     - 3
     - 0
     - 2
   * - ``pwr_off_path``
     - 13
     - 0
     - 5
   * - ``pwr_random_off``
     - 15
     - 0
     - 7
   * - ``pwr_reset_off``
     - 19
     - 0
     - 6
   * - ``pwr_commit_off``
     - 12
     - 0
     - 6
   * - ``pwr_stale_hold``
     - 10
     - 0
     - 4
   * - ``pwr_phase_half``, ``pwr_phase_sweep_a`` to ``_c``,
       ``pwr_phase_drift_fwd``, ``pwr_phase_drift_back``
     - 20, 30, 26, 25, 23, 26
     - 0
     - 8, 15, 14, 9, 13, 17
   * - ``pwr_reset_first_off_rst``, ``_off_por``, ``_off_all``
     - 22, 17, 17
     - 0
     - 9, 12, 6
   * - ``pwr_reset_first_waking_rst``, ``_waking_por``, ``_waking_all``
     - 23, 12, 22
     - 0
     - 11, 12, 5
   * - ``mode_write_off``
     - 21
     - 0
     - 5
   * - ``reset_beside_off``
     - 3
     - 0
     - 8
   * - ``drain_abort_writes``
     - 0
     - 0
     - 48
   * - ``reset_while_draining``
     - 108
     - 12
     - 224
   * - ``dr17_woken_pick`` (names none)
     - 3
     - 0
     - 6
   * - ``csr_access``, ``local_recovery_por``, ``pwr_reset_first_gated_por``
       (name none)
     - 0
     - 0
     - 8, 6, 2
   * - Every other run
     - 0
     - 0
     - 0

A router beside a neighbor that powers off sees the link fall only if its
own clock runs at that time or the change ungates it, so a run in which
neighbors power off in the same cycle counts fewer events than power-offs.
``drain_abort_writes`` powers off only tier 1, whose routers go off
together, so it counts no horizontal power-off, but tiers 0 and 2 see
node 4's vertical ones. The ``vert_off`` counts of ``csr_access``,
``local_recovery_por`` and ``pwr_reset_first_gated_por`` come from resets
of a neighbor tier that an idle router judged, as the rule allows.

Power management
----------------

Power management is checked at two levels. The ``bn_pwr`` testbench drives
the controller's published ports and compares every output in every cycle
with a model of the power states written from the specification and the
neighbor handshake. The mesh scenarios then check what is seen at the tier
ports: each tile's ``pwr_state_o``, ``pctl_off_req`` and ``pctl_off_ack``,
and the bond fields of every vertical link.

Power controller model
~~~~~~~~~~~~~~~~~~~~~~

``dv/common/bn_pctl_model.sv`` stands in for the tile's power controller.
The mesh testbench places one per node. It raises ``pctl_off_ack`` a random
number of cycles after ``pctl_off_req`` rises and lowers it the same way
after the request falls. You set the range with ``+pctl_lat_min`` and
``+pctl_lat_max`` (20 and 80 by default, the ramp of a real power switch).
The latencies come from ``+seed`` and the node number, so a run repeats
exactly.

The model carries the handshake rules as concurrent assertions: the
request never falls before the acknowledge rises, it never rises while the
acknowledge is high, and it is never unknown out of reset. A request that a
tile reset takes down before the acknowledge is counted as an abort, not an
error, because the protocol allows it. The mesh testbench adds that a tile
never reports Active or Clock-gated while its request or acknowledge is
high.

Unit testbench (dv/unit/pwr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model in ``tb_pwr.sv`` follows the protocol's nine internal states and
checks ``state_o``, ``pctl_off_req_o``, ``iso_o``, ``sleep_o``,
``links_on_o``, ``router_rst_n_o`` and ``router_en_o`` in the middle of every
cycle. Neighbors raise ``hold_all_i`` a few cycles after ``sleep_o`` and drop
it once ``sleep_o`` falls (``hold_none_i`` is its inverse), and the router
domain reports ``router_up_i`` a few cycles after its reset ends. Where a
test drives the answer itself, an aborted router is answered at once so
that its ``sleep_o`` can fall.
Add ``+trace`` to a run to print every cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``pwr_sleep_wake``
     - Idle count to gating, arrival, wake and busy while gated, abort from
       DRAIN and ISOLATE, the power-off handshake, wake from Off with a held
       wake, then random inputs. Fails unless every arc of the state diagram
       was taken. This is the test that the mutant table names for
       ``bn_pwr``.
     - A4
   * - ``pwr_thresholds``
     - Both thresholds 0, a gate threshold of 1 and of 65,535, an off
       threshold of 0, adjacent thresholds, and a threshold lowered while
       counting
     - A4
   * - ``pwr_commit_gate``
     - Wake, arrival and busy in the cycle that would end with gating, and a
       wake in the first gated cycle (three cover counts, each must be
       non-zero)
     - C1
   * - ``pwr_commit_off``
     - Wake and arrival in the power-off commit cycle, wake in ISOLATE and a
       wake held from OFF_REQ (four cover counts)
     - C1
   * - ``pwr_off_handshake``
     - Twelve power cycles with controller latencies of 20 to 80 cycles
     - A4
   * - ``pwr_reset_states``
     - Reset in each of the nine states, then a wake in the first cycle after
       it (fails unless a reset was seen in every state)
     - R
   * - ``pwr_random_1``, ``pwr_random_2``
     - Random inputs within the neighbor rules, with resets, at a slow and a
       fast pace
     - A4, R
   * - ``pwr_stale_hold``
     - After each of four power cycles the answer to the old request stays
       up for 10 to 13 cycles after ``sleep_o`` falls, with every hold at 1
       or only some of them, at ``OFF_THRESHOLD`` 1. ``sleep_o`` must not
       rise again until ``hold_none_i`` is 1 (PWR-10)
     - C1

Tile testbench (dv/unit/tile_pwr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_pwr.sv`` runs one ``bn_tile`` (node 0, no tier above or below)
with a slice model, the power controller model and four plane neighbors
that are off: each drives ``sleep`` = 1 and answers the tile's ``sleep``
with ``hold`` after ``hold_lag`` cycles. The bound checkers cover P1 to P5
on every link, and the testbench checks the four-phase order and the off
request at the pins.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``tile_gate``
     - Gating after idle, the wake penalty (limit 10 cycles), a reset while
       gated, every clock stopped at the end
     - A4
   * - ``tile_off``, ``tile_off_fast``
     - Three power cycles with links down at the off request, each woken by
       a read and followed by a write; the second with a controller that
       answers at once (PWR-06)
     - A4
   * - ``tile_off_sweep``
     - A read presented 0 to 11 cycles after ``sleep`` rises, so that it
       meets the drain, the commit, ISOLATE, OFF_REQ and Off (PWR-02).
       A request before OFF_REQ must not reach the controller
     - C1
   * - ``tile_stale_hold``
     - After a wake the neighbors' ``hold`` stays high for 250 cycles. The
       tile must wait at Clock-gated past ``OFF_THRESHOLD`` and drain only
       once every hold reads 0 (PWR-10)
     - C1
   * - ``tile_reset_off``
     - A tile reset with the off request waiting, while off, and while power
       returns after a wake (PWR-11), then a read and a write
     - R

Tile pair testbench (dv/unit/tile_pair)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_tile_pair.sv`` joins two tiles (a 2x1x1 mesh) through their East and
West ports, each with its own slice model and power controller model, and
runs the protocol model's two-router cases on a horizontal link. Every read
must return the data the slice holds, and the bound checkers run
throughout. ``dv/unit/tile_stack`` runs the same testbench with the second
tile above the first (a 1x1x2 mesh), joined through the bond on one clock,
as the ``stack_`` tests (``stack_reset_first`` for ``pair_reset_first``).
There ``stack_abort_both`` also aborts drains while
the far ``hold`` is still in its synchronizer, which is the situation of
PWR-03, though not at one chosen cycle.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``pair_abort_both``
     - Both tiles drain together and each reads the other's slice 0 to 9
       cycles after the drain (PWR-04)
     - C1
   * - ``pair_in_flight``
     - A write and a read toward a tile in the cycles around its drain
       (PWR-09)
     - C1
   * - ``pair_wake_beside_drain``
     - A tile woken from Off while its neighbor drains, at 16 offsets
       (PWR-05)
     - C1
   * - ``pair_gated_neighbor``
     - A clock-gated tile beside a tile that powers off and back, then
       traffic both ways (PWR-07)
     - C1
   * - ``pair_both_off``
     - Both tiles off, a write from one to the other: the first is Active
       while the second is still Off or Waking, and the data reads back
       (PWR-08)
     - C1
   * - ``pair_reset_first``
     - The tier's ``bn_rst_seq`` and ``bn_recover`` drive both tiles. The
       resets are ``rst_n`` and ``por_n`` with the link reset released from
       two cycles before to two cycles after the core reset, each reset pin
       through the sequencer, a reset of another tier reported over the bond
       with a read in flight, and the router domain reset after Off. After
       each one both tiles present a write and a read in the first cycle
       after it. AW and AR must be taken in that cycle, all four complete
       OKAY, the writes read back, and both epochs are as the Interface
       Specification states (section Reset inputs). The read in flight at
       the bond reset may end OKAY or SLVERR, and the epochs advance once.
     - R

Mesh scenarios
~~~~~~~~~~~~~~

The scenarios are in ``dv/top/mesh/tb_mesh_scn_pwr.svh``. ``mesh_small``
runs them on the 2x2x4 mesh in every landing, and ``mesh`` lists the 4x4x4
runs in ``tests_full.txt``. The wake penalty is the latency of a request
from its port handshake to the slice port (the first flit) through sleeping
routers, less the latency of the same request sent 12 cycles behind a warm
request on the same path, which keeps every router on the path awake.

The power-off runs write ``OFF_THRESHOLD`` in every tier through the
register port (``+off_threshold``, 800 cycles on the 2x2x4 mesh and 4,000
on the 4x4x4 mesh), so that each step takes hundreds of cycles instead of
65,536. ``mesh/pwr_wake_off`` keeps the reset value. In these runs a
monitor also checks the handshake on every vertical link from the raw bond
outputs of both tiers. ``sleep`` may rise only while the far ``hold`` reads
0 and fall only while it reads 1, ``hold`` may rise only while ``sleep``
reads 1 and fall only while it reads 0, and ``pctl_off_req`` may rise only
while every bond ``hold`` toward the tile reads 1 (rules P3 and P4). A link
is not judged until both tiers have been out of reset for 8 cycles.
``+trace_handshake=1`` prints every edge of ``sleep``, ``hold`` and the
tiles' power states.

A vertical link is judged still from its raw bond outputs (write pointer,
credit counts and ``wake`` of both ends). Between two clock-gated routers it
must not have moved for 100 cycles. Once an end is off, its session has
ended in the cycle its ``pctl_off_req`` rose, and each end clears its
pointers and credit counts while it holds ``alive`` low for 12 cycles
(section Link bring-up and link down of the specification). The link must
then be still from 16 cycles after the later session end, which adds the
far end's synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``pwr_idle_gate``
     - After traffic and 2,000 idle cycles every tile reports Clock-gated or
       Off, the bond of every vertical link is still, and no power-off is
       requested. Traffic then completes.
     - A4
   * - ``pwr_wake_gated``
     - Wake penalty of 10 cycles or fewer for reads and writes on the local
       path, one hop in x, y, up and down, and corner to corner
     - A4
   * - ``pwr_random_gate``, ``pwr_random_off``
     - Random traffic in rounds with idle gaps long enough to gate, and for
       ``pwr_random_off`` to switch off after every second round, scoreboard
       running. Prints the gate, wake and power-cycle counts and requires
       them to be non-zero. With four rounds or more, some router must also
       be switched off a second time after a wake from Off.
     - A4, I2
   * - ``pwr_commit_gate``, ``pwr_commit_off``
     - A node reads its own slice, idles and reads again. A calibration
       read first finds the cycle that ends with gating (the cycle before
       ``PWR_STATE`` reads Clock-gated) or the commit to power-off (two
       cycles before ``pctl_off_req`` rises), and the sweep then moves the
       second read's first ARVALID cycle across it. A request up to the
       commit cycle, or up to the isolate cycle for power-off, must keep the
       router awake, and a later one must find the commit in the calibrated
       cycle. Every read completes, and both cover counts (a request in the
       commit cycle and one just past the last abort point) must be non-zero.
     - C1
   * - ``commit_neighbor_gate``, ``commit_neighbor_west_off``,
       ``commit_neighbor_below_off``
     - As ``pwr_commit_*``, but the swept request is a write from a
       neighbor (node 16 west of node 17, or node 1 below it) into the
       committing router's slice, so the wake reaches it over a link. The
       power-off runs set ``COST_CFG.CLAMP`` to 0 and have the source read
       its own slice every 200 cycles until 400 cycles before the write, so
       that the source's router does not drain beside the committing one. A
       monitor takes the cycle in which the committing router sees the
       ``wake`` from the source: on the tier's link nets for the west
       neighbor, and on the bond plus two synchronizer cycles for the one
       below. If that cycle is earlier than the one before ``pctl_off_req``
       rises, the run fails, because a wake in the commit cycle or the cycle
       after it aborts the sequence. Every write completes with OKAY and a
       read-back returns it, and the gated run keeps the wake penalty to 10
       cycles. The sweep must hold a trial that stayed awake and one whose
       write was already issued when the router committed, and in the
       power-off runs some aborted trial must have had its wake seen in the
       calibrated commit cycle or later. The power controller models and the
       bond handshake monitor must report no error. The two power-off runs
       are in ``mesh_small/tests_full.txt``.
     - C1
   * - ``pwr_wake_off``
     - Every tile is Off with its request acknowledged. A corner-to-corner
       read wakes exactly the routers on its path, and its added latency is
       reported.
     - A4
   * - ``pwr_off_path``
     - Three reads, each into a mesh that is off (corner to corner both ways,
       and across a tier and the stack). The routers that left Off must be
       exactly those on the path that the routing model gives. It takes the
       admissible set of ``bn_route_model_pkg`` in the reset mode, and at
       each hop the fixed pick among the ports toward awake routers, or
       among all ports when none is awake. The request runs first, so the
       response prefers the routers it woke. The count is printed.
     - A4
   * - ``pwr_reset_gated``, ``pwr_reset_off``
     - A tier reset while every router sleeps, traffic from the first cycle
       after it, then gating again
     - R
   * - ``pwr_reset_first_gated_rst``, ``_gated_por``, ``_gated_all``,
       ``_off_rst``, ``_off_por``, ``_off_all``, ``_waking_rst``,
       ``_waking_por``, ``_waking_all``
     - ``rst_n`` of one tier, ``por_n`` of one tier and ``rst_n`` of every
       tier, each while the routers outside one busy tier are Clock-gated,
       Off, or with one router Waking from Off (0 to 8 cycles after it
       reads Waking). The busy tier's initiators read and write among
       themselves, so transactions are open at the reset. Every router of a
       reset tier outside the busy tier must be in the named state. Each
       reset tier gets the first-cycle checks of ``reset_first_access``
       (an APB read in the link-reset lead, no transfer while closed, an
       AXI request and an APB write in the first open cycle). Traffic then
       completes and every router sleeps again after 2,000 idle cycles.
     - R, A4
   * - ``pwr_phase_half``, ``pwr_phase_sweep_a`` to ``_c``,
       ``pwr_phase_drift_fwd``, ``pwr_phase_drift_back``
     - ``GATE_THRESHOLD`` 8 and ``OFF_THRESHOLD`` 400. Six bursts of
       random traffic, after which the mesh idles until every router and
       vertical link sleeps (even rounds) or every router is off (odd
       rounds). The tiers run at half a cycle, at three sets of offsets
       (down to 1 ps from alignment) or drift both ways. The counts of
       gate, wake, off and power-up events, of links seen still between
       gated routers and between off routers, and of link session ends and
       starts must all be non-zero. The scoreboard checks every
       transaction, and ``POISON_COUNT`` and ``STALE_COUNT`` must be 0.
     - A4, A5
   * - ``pwr_stale_hold``
     - Counterexample ``PWR-10``. With every router off, ``OFF_THRESHOLD``
       of one tier is set to 1, so its routers drain again as soon as they
       are awake and idle. A read of one router's own slice wakes it, and a
       reset of the tier then wakes all of them with no traffic. The
       power controller models ramp in 100 to 300 cycles, so the routers of
       the tier power up far apart and each comes up with no powered
       neighbor and no link to bring up. The handshake monitor must see no
       ``sleep`` raised on a ``hold`` that is still high, and the cover
       count (``sleep`` raised again within 6 cycles of the far ``hold``
       falling, so the router waited on it) must be non-zero.
     - C1
   * - ``pwr_load``
     - Uniform traffic at 5 % offered load, 3:1 reads to writes, for the
       enable count below
     - A4

The runs for the design review of the power-off handshake are in
``dv/top/mesh/tb_mesh_scn_review.svh`` and run on the 2x2x4 mesh with
``OFF_THRESHOLD`` at 800, the bond handshake monitor on.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Test
     - Checks
     - Items
   * - ``drain_abort_writes``
     - DR-21. Only tier 1 powers off. Node 4 reads its own slice, and a
       calibration run finds the cycle in which its ``sleep`` rises on the
       bond. Nodes 0 and 8 then each write 9 flits to node 4's slice, pushed
       in one cycle, and the push is swept over 14 cycles around that edge.
       Both writes must complete within 3,000 cycles in every trial and read
       back as written, and the cover count (a slice write starting at node
       4 while its ``sleep`` is high) must be non-zero.
     - C1
   * - ``mode_write_off``
     - DR-06. With every router Off, ``MODE`` is written to XYZ in every
       tier by the mode change procedure. A read from the far corner to node
       0 must wake exactly the routers on its XYZ path and its response
       path, and random traffic then completes. The same is done back to
       balanced odd-even against the path model of ``pwr_off_path``.
     - A4, I1
   * - ``reset_beside_off``
     - DR-22. Only tier 1 powers off. Tier 2 is reset while every router of
       tier 1 is Off, every tier must leave recovery with tier 1 still Off,
       and traffic from every initiator then completes.
     - R

The run for review finding DR-17 is in
``dv/top/mesh/tb_mesh_scn_dr17.svh`` and runs on both meshes in every
landing (``dr17_woken_pick``). It takes the first source whose admissible set
from Local toward the node one step east or north and one tier up holds
that step and Up, with the step as the fixed pick (the routing model
decides). ``OFF_THRESHOLD`` is lowered in the source's tier only, so that
tier powers off while the tier above stays awake. The testbench reads the
tier's nets between the tiles and the bond outputs, so it sees the source's
``wake`` toward its fixed pick, whether the fixed pick and the router above
read asleep (``sleep`` = 1 or the link not up), and each router's routed
flits.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Case
     - Checks
     - Items
   * - Fixed pick being woken
     - A one-beat write to the destination wakes the source, takes the
       fixed pick and waits for it, so the source drives ``wake`` toward
       it. A read to the destination is then accepted at the source. In
       each of the 5 cycles from its AR handshake, within which the NI must
       write its head into the router, the fixed pick must read asleep with
       ``wake`` high and the router above awake. The fixed pick is then
       asleep but being woken, so it is not the worst choice, and its copy
       holds the hop count, which the router above cannot beat. The router
       above must route no flit before the read reaches the destination
       slice.
     - DR-17
   * - Fixed pick asleep and not woken
     - Once the tier is Off again, a read of the source's own slice wakes
       the source, and a read to the destination follows. The fixed pick
       must read asleep with ``wake`` low in those 5 cycles, the router
       above must route the read, and the fixed pick must still be Off when
       the read reaches the slice.
     - DR-17

The slices answer writes after 200 cycles, so that the write's response
cannot pass the router above before the read reaches its slice, and the
power controller models take 60 cycles, so that the fixed pick is still
waking when the read is selected. On the 2x2x4 mesh the source is node 0
and the fixed pick East (node 1). The router above routed 0 flits in the
woken case and 1 in the sleeping case. The 4x4x4 run takes the same source
and pick, with node 16 above, and gives the same counts.

Offered load counts every flit that the NIs inject, requests and
responses, per node and cycle. Reads and writes of AxLEN 0 to 7 both carry
AxLEN + 3 flits, so 5 % is one transaction per node every 130 cycles on
average.

Flop-cycles under enable
~~~~~~~~~~~~~~~~~~~~~~~~

``make enable-count`` measures the router's flop-cycles under clock enable
against the ungated count, in three steps:

1. Yosys reads ``rtl/bn_tile.f`` as synthesis does (``BN_ASAP7``, so every
   ``bn_clk_gate`` is a PDK clock gate), lowers it to single-bit flops and
   counts the flops on each gate's output and on the ungated clock
   (``scripts/enable_flops.tcl`` and ``scripts/enable_flops.py``). A flop
   belongs to the router when its output is named under ``u_router``.
2. The 2x2x4 mesh is built with a counter bound to every ``bn_clk_gate``
   (``dv/common/bn_clk_gate_count.sv``) and runs ``pwr_load`` for 20,000
   cycles after a warm-up. Each counter counts the cycles in which its
   input clock ticks with the enable high, so a gate behind another gate
   counts only the cycles that reach it.
3. The ratio is the sum over gates of flops times enabled cycles, plus the
   ungated router flops times all cycles, divided by all router flops times
   all cycles, over every tile of the mesh.

The target prints beside the figures and fails when a figure cannot be
obtained or the router ratio is above 15 %. ``make power`` then reads the
tile netlist of ``make synth`` and the VCD of one tile (tier 1, tile 0) from
the same run into OpenSTA at the slow corner and reports the power. The
power is reported, not targeted, and both targets run outside CI.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Measure
     - Requirement
     - Result
   * - ``bn_pwr`` against the protocol model (``make test``, eight ``pwr``
       tests)
     - every output, every cycle
     - All eight pass, every arc of the state diagram is taken and every
       commit-cycle cover point is hit
   * - Gating after 2,000 idle cycles (``mesh_small/pwr_idle_gate``)
     - every router and vertical link gated
     - All 16 routers Clock-gated and every vertical link still with
       ``sleep`` set and ``awake`` clear. The last router gated 15 cycles
       after the last transaction ended.
   * - Wake penalty from Clock-gated (``mesh_small/pwr_wake_gated``)
     - 10 cycles or fewer
     - 0 cycles for reads and writes on every path: local 7 cycles, one
       hop in x or y 10, one hop up or down 12, corner to corner 28, the
       same as through awake routers
   * - Commit-cycle sweep (``mesh_small/pwr_commit_gate``)
     - both cover counts non-zero, no loss
     - Pass. Both cover counts are 1, for Clock-gated and for power-off
       (``pwr_commit_off``)
   * - Power-off runs (``mesh_small/pwr_wake_off``, ``pwr_off_path``,
       ``pwr_random_off``, ``pwr_reset_off``, ``pwr_commit_off``,
       ``pwr_stale_hold``)
     - as in the table above, wake from Off reported
     - All six pass. Every router reaches Off 853 to 935 cycles after the
       mesh goes idle with ``OFF_THRESHOLD`` at 800. ``pwr_off_path`` wakes
       exactly the routers on each model path (7, 8 and 5), and
       ``pwr_random_off`` passes with 32 power-offs and 16 power cycles.
       The wake from Off for a read from node 0 to node 15 adds 457 cycles
       (reported). Vertical links with both ends off last moved 9 cycles
       after the later session end (limit 16). In ``pwr_stale_hold`` all
       four routers of the reset tier raise ``sleep`` again in both bond
       directions while the old ``hold`` is still crossing (cover count 8
       after the reset, 0 after the read).
   * - Power across offset tiers (``mesh_small/pwr_phase_half``,
       ``pwr_phase_sweep_a`` to ``_c``, ``pwr_phase_drift_fwd``,
       ``pwr_phase_drift_back``)
     - every transaction once, routers and links gated, off and woken
     - All six pass in about 3,600 cycles each. Each run sees 113 to 122
       gate events, 65 to 74 wakes from Clock-gated, 48 power-offs and 32
       power-ups, all 12 vertical links still between gated routers in
       each of three gaps and between off routers in each of three, and 72
       link session ends and 72 starts. ``POISON_COUNT`` and
       ``STALE_COUNT`` read 0 in every tier.
   * - Resets while gated, off or waking (``mesh_small/pwr_reset_first_*``)
     - every transaction once, ports closed in reset, first-cycle accesses
       accepted
     - All nine pass. The reset lands with every router of the reset tiers
       outside the busy tier in the named state, or with the chosen router
       Waking, and with 59 to 65 transactions open. Every reset tier offers
       and takes an AXI request on all four initiator ports in its first
       open cycle. The reads that woke a router from another tier are
       answered SLVERR by recovery.
   * - 4x4x4 power-off runs (``mesh/pwr_wake_off``, ``pwr_random_off``,
       ``pwr_reset_off``, ``pwr_stale_hold``, ``make test-full``)
     - as in the table above
     - All four pass, with ``pwr_idle_gate`` and ``reset_first_por_all``
       on the same build. ``pwr_random_off`` runs four rounds, so every
       router is switched off twice with a wake between (128 power-offs
       and 64 power-ups). In ``pwr_wake_off`` every router is Off 65,840
       cycles after traffic ends, links last moved 9 cycles after the later
       session end, and the read from node 0 to node 63 adds 668 cycles
       (reported). ``pwr_stale_hold`` has a cover count of 6.
   * - Random traffic with gating (``mesh_small/pwr_random_gate``)
     - no loss, gating seen
     - Scoreboard clean, 117 gate and 101 wake events
   * - Router flop-cycles under enable at 5 % load (``make enable-count``)
     - 15 % or less
     - 6.10 % (372 million of 6,110 million router flop-cycles, 16 tiles,
       20,000 cycles at 0.050 flits/cycle/node). The router has 19,094
       flops, 19,078 of them behind a clock gate. Before the cost tables were
       put behind their own gates (one per eight entries), 5,985 flops sat
       directly on the router's clock, which ran in 99.75 % of the cycles,
       and the figure was 32.09 %. The whole tile, NIs included, is at
       52.44 %.
   * - Tile power at the slow corner (``make power``)
     - reported
     - 65.7 mW for tier 1, tile 0 over cycles 1,300 to 5,300 of the load
       run: register-file macros 53.7 mW, sequential 6.5 mW, combinational
       5.4 mW, clock 0.15 mW, leakage 8.7 mW of the total. Only 5,354 of
       851,139 pins took their activity from the VCD (the tile's ports and
       the few nets whose names survive flattening). OpenSTA propagates the
       rest from them and from its default activity, and the clock tree is
       ideal before layout, so the figure is an estimate of the netlist
       from ``make synth``, not a sign-off number. The macro power comes
       from the PDK's placeholder register-file libraries.

``make enable-count`` and ``make power`` were run on the design before the
neighbor handshake for power-off was merged, on one build of the 2x2x4 mesh
with the enable counters and a VCD of tier 1, tile 0 (4,000 cycles, 4.7 GB,
because Verilator writes the whole testbench whatever scope is given). The
other mesh figures were measured before the last change to ``bn_pwr``'s
power-up sequence, except the power-off, phase and reset runs above and
the 4x4x4 runs below.

Protocol model counterexamples
------------------------------

Each fault that a protocol model finds in an earlier rule has a test.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Model fault
     - Test
     - Status
   * - ``EARLY_SLVERR``: write performed after its SLVERR
     - mesh_small ``reset_write_order``
     - Exists
   * - ``LOCAL_RECOVERY``: a dropped write from a reset tier lands after
       newer traffic
     - mesh ``local_recovery`` and ``local_recovery_por``, and the
       scoreboard's check on every reset run
     - Exists
   * - ``KEEP_SLICE``: an old slice answer paired with a new request
     - mesh_small ``reset_stale_read_dst``; ni_tgt ``ni_tgt_reset``
     - Exists
   * - ``NO_BYPASS``: tail released while the same ID allocates
     - ni_init ``ni_init_same_id_alloc_release``: one ID, the last R beat or
       the B of the only outstanding slot is stalled and then handshaked in
       the cycle the next same-ID AR or AW is accepted (cover point CP-NI-02,
       the test fails if it is never hit)
     - Exists
   * - ``PWR-10``: a stale ``hold`` at DRAIN entry
     - mesh_small and mesh ``pwr_stale_hold``: routers drain again right
       after a wake and after a tier reset, with the bond handshake monitor
       on
     - Written, known failing until power-off is built
   * - ``PWR-11``: reset during the power controller handshake
     - pwr ``pwr_reset_states`` (reset in OFF_REQ, in OFF and while the
       acknowledge falls, then bring-up through POWER_UP, RESET and
       BRING_UP). The mesh version needs power-off.
     - Exists at unit level
   * - ``NO_PICK_STALL``: one slot released twice
     - ni_init ``ni_init_release_pick``: one ID, single-beat bursts and RREADY
       and BREADY low half the time, so releases of one ID fall in
       consecutive cycles and two cycles apart across a ready stall (cover
       point CP-NI-03, the test fails if either is never hit)
     - Exists

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in
``dv/formal/proofs.txt``, three at a time, each under its own time limit.
``make formal-full`` runs the longer list in ``dv/formal/proofs_full.txt``
the same way, outside CI. Each prints one line per proof as it starts and
ends, then a result line per proof (``PASS`` with its depth, or
``unbounded`` for a proof in ``prove`` mode, and its run time, ``FAILED``
with the first failed assertion, or ``KNOWN`` for a proof listed in
``dv/known_failing.txt``), and ends with ``N passed, N failed``. A failed
assertion, an unreached cover statement, an error, an undecided result and
a time-out all fail the target. It stops at once if ``sby``, ``yosys``,
``yosys-smtbmc``, ``yosys-abc``, ``yices-smt2`` or ``bitwuzla`` is
missing. ``make ci`` runs ``make formal`` beside the other targets.

Harnesses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Design under proof
   * - ``bn_fv_router``
     - One ``bn_router`` built for the 2x2x2 mesh. With ``NODE=64`` a free
       constant places it at any of the eight nodes, so one proof covers
       every position with its own plane parity and edges. Every port that
       faces a neighbor has a
       formal source and a formal receiver. A port at the mesh edge carries
       no flit and no credit, with ``alive`` and ``ready`` low, as
       ``bn_tier`` ties it. Balanced odd-even routing. With
       ``RSP_ONLY`` every source sends responses only, so the request VCs
       stay empty.
   * - ``bn_fv_rsp_turns``
     - One ``bn_alloc`` with every input free, for the count of response VC
       grants that a waiting head can lose (section Response bound of one
       router).
   * - ``bn_fv_vlink``
     - Two ``bn_vlink`` joined through the bond, both directions, each on
       its own tier clock. Tier B runs in step with tier A (phase 0), half a
       cycle after it, or drifting. With ``SKEW`` the bond arrives half a
       cycle late in both directions, except the FIFO entry (see Results).
       Link and core reset are released together after 4 cycles of each
       tier's clock. Each formal source stands for the router's S2 stage:
       its valid and VC drive the link's ``ahead_valid_i`` and
       ``ahead_vc_i``, and a register stands for the output register, so
       the same flit reaches ``from_router`` one cycle later. With
       ``INDUCT`` (phase 0 or half, no skew, no drift)
       it adds the invariants of the induction proofs and assumes that each
       router input returns its whole depth after reset, one credit per VC
       a cycle.
   * - ``bn_fv_xbar_out``
     - One ``bn_xbar_out`` alone. Free inputs stand for the allocator, the
       input buffers' S2 read and the receivers, each held for a whole cycle
       and bound by the contract in section Composition of the proofs. Each
       output is either live or a mesh edge (a free constant), and a live
       receiver stays ready after reset.
   * - ``bn_fv_mesh``
     - The whole 2x2x2 mesh: eight ``bn_router`` and four ``bn_vlink``
       pairs on one clock, horizontal links wired router to router. Each
       router's Up and Down S2 valid and VC drive the ``ahead_valid_i`` and
       ``ahead_vc_i`` inputs of its links, without the tile's clamp. Every
       Local port has a free request source, a free request receiver, a
       response source and an always-ready response receiver.

Under drift either tier clock may hold for one solver step, at most once
every 8 cycles, which moves the other tier by half a cycle in either
direction. Every flop samples on the rising edge, so what matters between
two tiers of one frequency is the order of their edges. Phase 0 gives
coincident edges and any other fixed phase gives alternating edges, which
the half-cycle offset stands for. Drift adds the passages between the two.

The formal builds make these abstractions. The cost stub and the free
sources and receivers only add behavior. The response drain is an
assumption that the progress bound needs, and it narrows the other
properties to traces in which responses drain.

* The formal file lists (``dv/formal/*.f``) define ``BN_FLIT_DATA_W`` as 98
  and ``BN_FLIT_SIDE_W`` as 2, and ``bn_pkg`` takes the flit widths from
  them. The payload then holds the whole 97-bit header and one reserved
  bit, and the side field the response code. Simulation, lint and
  synthesis never set these defines, so the product keeps its 256-bit
  payload and 32-bit side field. A router and a vertical link store and
  move the payload without reading anything but the header fields, so the
  cut bits are data to them (a data-independence argument taken from the
  specification, not checked in the RTL).
* The router tasks tagged ``lean`` in ``router.sby`` then flatten the model,
  split every multi-bit register and gate into single bits and drop every
  bit that reaches no assertion, assumption or cover statement
  (``splitcells``, ``splitnets -driver``, ``opt_clean``). This takes most of
  the payload out of the input buffers and the crossbar, because neither a
  property nor the control logic reads it, and cuts the register bits of
  the node 0 model from about 24,900 to 11,200. Logic outside the cone of
  every property cannot change a result, so this loses nothing.
* Storage is the flop model behind ``bn_ram_1r1w`` and the crossing FIFO's
  own flops, mapped to registers (``memory_map``). ``BN_ASAP7`` is not
  set, so no macro is instanced. The macro branch of the wrapper keeps the
  same read and write timing.
* ``bn_cost`` is replaced by a stub that draws a cost per axis for every
  rank lookup in every cycle and sends no entries. Any admissible port can
  win under such ranks, so cost selection with free ranks also stands for
  buffer-level selection, which picks from the same admissible set.
* Power management is held Active. No ``bn_pwr`` is built, the vertical
  links see their router enabled, on and out of reset, and every ``sleep``,
  ``hold`` and ``wake`` is low. The clock gates are the library's own
  (``rtl/lib/bn_clk_gate.sv``) and the proofs run with ``multiclock on``,
  so a gated register moves only when its enable is set. Sleep, power-off
  and wake are not covered by any proof.
* A source sends only while it holds a credit, keeps the packets of each
  VC whole and in order, and may interleave VCs. Write requests use REQ0
  (2 to 9 flits, ``ordered`` set), read requests REQ1 (one flit), and
  responses RSP0 or RSP1 (2 to 9 flits, or one for a write response). A
  head names a destination in the mesh that a minimal legal route could
  bring through that input, and carries the admissible set and pick for
  this router. The harness computes these from the turn rules itself
  (``dv/formal/bn_fv_pkg.sv``).
* A receiver holds its depth per VC, advertises it one credit per VC per
  cycle after reset, and then returns one credit per flit it drains.
* The response class drains: receivers drain response VCs and return their
  credits at once, and a source sends the next flit of an open response
  packet in every cycle in which it holds that VC's credit. The request
  class is free, so request flits may stall for ever.
* The solver picks one source and one packet to follow (a free constant).
  That packet's flits carry a mark in payload bit 25 (``hdr.tag[0]`` on
  the head) and their flit number in bits 29 to 26. All other packets carry
  0 there. Because the choice is free, a property of the chosen packet
  holds for every packet.
* For the FIFO occupancy (``fill`` tasks) the link pair carries no flits,
  and each sender instead writes a free cost entry in any cycle. Cost
  entries need no credit, so every pattern of writes that flits and cost
  entries can make together is among these.

Properties
~~~~~~~~~~

A monitor (``bn_fv_link_mon``) sits on every link of a harness. It keeps the
sender's credit count from the link wires: the credits returned minus the
flits sent, per VC, from reset. In the router harness the credit rule is
also checked whole on every live link and VC, from the router's own
counters and the formal source and receiver: the sender's credits, the
flits and credits on their way and the receiver's occupied and owed slots
add up to the depth. A credit counted twice, lost or spent without a flit
breaks it.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Property
     - Rule
     - Concurrent SVA in simulation
   * - ``credit_conserved_in``
     - At each router input: the source's credits, the router's occupied
       slots for the VC, the freed slots not yet returned and a credit in
       its return register add up to the input depth (router harness).
     - ``a_credit_conserved`` (``bn_credit_chk``, on every ``bn_inport``)
   * - ``credit_conserved_out``
     - At each router output: the router's credit counter, the flits granted
       and not yet taken by the receiver, the receiver's occupied and
       unadvertised slots and a credit on its way back add up to the
       receiver's depth (router harness).
     - ``a_credit_count`` (``bn_credit_out_chk``, on every ``bn_xbar_out``)
       with ``a_credit_conserved`` at the far input
   * - ``credit_spend``
     - A flit is sent on VC v only while the sender's count for v, with any
       credit arriving in that cycle, is at least 1.
     - ``credit_spend`` (``bn_flow_chk``)
   * - ``credit_bound``
     - The sender's count for v never exceeds the receiver's depth.
     - ``credit_bound``, ``credit_bound_out`` (``bn_flow_chk``)
   * - ``packet_head``, ``packet_body``
     - A flit on a VC with no open packet is a head, and a flit on a VC with
       an open packet is not.
     - ``packet_head``, ``packet_body`` (``bn_flow_chk``),
       ``a_link_head_outside``, ``a_link_body_inside`` (``bn_xbar_out_chk``)
   * - ``class_isolation``
     - A head travels on a VC of its own class: requests on REQ0 or REQ1,
       responses on RSP0 or RSP1.
     - ``a_class_isolation`` (``bn_class_chk``, on every ``bn_router``)
   * - ``write_on_req0``, ``read_on_req1``
     - A write request head travels on REQ0 and a read request head on REQ1.
     - ``a_write_on_req0``, ``a_read_on_req1`` (``bn_class_chk``)
   * - ``chosen_once``
     - The chosen head crosses each link at most once.
     - ``flit_no_duplicate`` (``bn_flow_chk``)
   * - ``chosen_order``
     - The chosen packet's body flits cross each link on the VC of its head,
       numbered in order, none repeated.
     - ``flit_no_duplicate``
   * - ``chosen_contiguous``
     - Between the chosen head and tail on a link, every flit on that VC
       belongs to the chosen packet.
     - ``packet_head``, ``packet_body``
   * - ``chosen_left_once``
     - A chosen flit leaves the router or link pair only after it has
       entered, and only once.
     - ``flit_no_duplicate``, ``flit_no_loss``
   * - ``chosen_progress``
     - A chosen response flit leaves within ``BOUND`` cycles of the cycle
       in which it entered: 778 in the router harness (section Response
       bound of one router), 9 cycles of the receiving tier in the link
       pair harness.
     - ``rsp_progress`` (``bn_flow_chk``)
   * - ``fifo_fill``
     - While the link is up, the sender's view of its crossing FIFO (its
       write pointer less the synchronized read pointer) holds at most
       ``FILL_MAX`` entries (link pair harness).
     - ``a_fill_max`` (``bn_vlink_fill_chk``, on every ``bn_vlink_tx``)
   * - ``credit_held_out``
     - At each output of the output stage and each VC: the credit counter
       and the flits in S2 and in the output register add up to the credits
       the link has returned less the flits it has carried. Every granted
       flit therefore leaves exactly once (output stage harness).
     - ``a_credit_count`` (``bn_credit_out_chk``)
   * - ``vc_owned``
     - An output VC reads as busy exactly from its allocation to the grant
       of its packet's tail, so it is never given to a second packet before
       that tail (output stage harness).
     - ``a_busy_owned``, ``a_owner_single`` (``bn_xbar_out_chk``)
   * - ``credit_conserved_bond``
     - Per direction and VC of a link pair: the router's credits, the
       credits the sender owes it, the credits on their way back across the
       bond, the flits in the crossing FIFO, the credits the receiver has
       not lent and the router input's occupied, unadvertised and returning
       slots add up to 8 (link pair harness). A flit in the output register
       has claimed its FIFO slot and counts as a FIFO flit before its entry
       is written.
     - None for the whole sum. ``a_credit_conserved`` (``bn_credit_chk``)
       checks the far input's part.
   * - ``flits_conserved_bond``
     - Per direction and VC: the flits given a slot in the crossing FIFO
       less the flits read out of it equal the flits in it, the claimed
       slot included (link pair harness).
     - ``a_read_written``, ``a_fifo_overflow``, ``a_claim_stored``,
       ``a_claim_slot`` (``bn_vlink_chk``)
   * - ``fifo_no_overwrite``
     - The sender never holds more than 8 unread entries, so no entry is
       overwritten before the far end reads it (link pair harness).
     - ``a_fifo_bound`` (``bn_vlink_chk``)

``bn_flow_chk`` (``rtl/chk/bn_flow_chk.sv``) holds the concurrent SVA forms
and is bound to every ``bn_router`` by ``rtl/chk/bn_flow_binds.sv``, which
``rtl/bn_chk.f`` lists. It therefore runs in the router testbench and in
every build that contains routers: the tile library of ``mesh`` and
``mesh_small``, ``noc``, ``noc_elab``, ``noc_elab_z4``, ``noc_elab_full``,
``tile_pair``, ``tile_pwr`` and ``tile_stack``. Simulation has no chosen packet, so the SVA
forms of the chosen-packet rules count flits per class at the router's
ports: no more flits or heads leave than entered (``flit_no_duplicate``),
and the router reports idle only with every flit gone (``flit_no_loss``).

In a running network a link can go down while the router stays up, and the
checker follows the link rules of the specification for this rather than
the router's own counters:

* Every ledger and flit count restarts at the router's own reset, which
  also ends every power-off.
* An output whose receiver drops ``ready`` restarts at zero credits with no
  open packet, and must send nothing until ``ready`` is high again
  (``no_flit_down``).
* An input whose sender drops ``alive`` restarts with no credit
  outstanding, and must return no credit until ``alive`` is high again
  (``no_credit_down``).
* Neither rule applies to Up and Down. The vertical link drops what the
  router sends while the link is down and returns its credits, and the
  router keeps its counts across a session end, so these ledgers restart
  only at the router's own reset. Note that the link reset drops the
  vertical link's ``ready`` ``RST_LEAD`` cycles before the router's reset,
  and the router may still send on Up and Down in that window.
* A vertical neighbor that powers off ends its bond session while it reads
  ``sleep`` = 1. The vertical link stays ready toward the router, so the
  router sees only ``alive`` fall on Up or Down. The neighbor committed
  idle with every ``hold`` at 1, so every credit of its flits must then be
  home and no packet may be open on that input or output
  (``vert_off_in_home``, ``vert_off_out_closed``). The router must then send
  nothing on that output until the neighbor reads ``sleep`` = 0 with its
  session up again (``vert_off_quiet``). A reset of the far tier also ends
  the session, and after ``por_n`` the far ``sleep`` can rise before the
  session end reaches the router, with packets still open. The checker
  therefore judges a session end only when the router read ``sleep`` = 1
  with the session up for 5 of its cycles first, which the drain handshake
  across the bond always takes, or when the router was idle, in which case
  every claim holds whatever ended the session. A busy router is never
  clock-gated, so its count is in tier cycles. A reset of the far tier that catches the neighbor
  while it drains is judged like a power-off, because that neighbor began
  its drain idle.
* Every link of a tier resets with the router, so a horizontal link that
  goes down while the router runs belongs to a neighbor that powers off.
  That neighbor drops ``ready`` and ``alive`` while it reads ``sleep`` = 1
  (``down_by_off``), and every credit must then be home in both directions
  (``off_out_home``, ``off_in_home``). A tier reset that catches a neighbor
  while it drains takes the link down with the router. The specification
  makes no claim about that neighbor's credits, and the ledgers restart
  with the router. A tier reset begins with its link reset, which drops the
  ``ready`` of Up and Down ``RST_LEAD`` cycles before the router's reset,
  and the checker counts one that begins while a horizontal link is up,
  the neighbor reads ``sleep`` = 1 and the router's own ``sleep`` is not
  answered. The drain never lasts until the router's reset, because the
  draining router aborts within the link reset's lead.

``rsp_progress`` requires a response flit to leave within 16 cycles while
response flits are inside, every response packet inside has fully entered,
and every output that is not a tied-off edge holds credit on both response
VCs toward a neighbor that is up, reads ``sleep`` = 0 and does not hold. A
response that waits for a neighbor to wake therefore does not count. It is
reached in six of the ten router tests (each of them fails with a bound of
2).

The cover statement ``chosen_leaves`` (a chosen response flit leaves) runs
as its own task for each harness and must be reached, so that a harness
that stops all traffic fails.

``bn_class_chk``, ``bn_credit_chk``, ``bn_credit_out_chk`` and
``bn_vlink_fill_chk`` are bound by ``rtl/chk/bn_binds.sv`` and listed in
``rtl/bn_chk.f``, and the router and vertical link testbenches list them
too. The proofs start from reset and cover no restart, so in simulation
``a_credit_conserved`` stops for a VC at its first restart and
``a_credit_count`` stops for an output once its receiver has gone down.
``a_fill_max`` checks 6 entries, the largest occupancy the proofs find
(section FIFO occupancy). The router, ``vlink``, ``tile_pair``,
``tile_pwr``, ``tile_stack`` and ``mesh_small`` testbenches, the 4x4x4
mesh, ``noc_elab`` and ``noc_elab_full`` have been run with them in the
final ``.ci/run`` of this tree. With the write pointer advanced a cycle earlier and
the claim checks of ``bn_vlink_chk`` added, the ``vlink``, ``tile_pair``
and ``tile_stack`` testbenches were run again: 51 tests passed, and
``vlink/loop_drift`` failed as listed in Known Issues.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 16 42 18

   * - Proof
     - Depth
     - What the depth reaches
     - Result
   * - ``xbar_out_prove`` (``make formal``)
     - Unbounded. k-induction (``smtbmc`` with Yices), k = 12 steps
       (6 cycles)
     - Every cycle after reset, every output and VC.
     - PASS (13 s)
   * - ``xbar_out_cover`` (``make formal``)
     - 24 steps
     - A packet's tail leaves on Up in step 9 and on East in step 11.
     - PASS (7 s)
   * - ``vlink_prove_phase0``, ``vlink_prove_half`` (``make formal``)
     - Unbounded. k-induction (``smtbmc`` with Yices), k = 16 steps
       (8 cycles)
     - Every cycle after reset, both directions and every VC, for
       ``credit_conserved_bond``, ``flits_conserved_bond``,
       ``fifo_no_overwrite`` and ``fifo_fill`` at 5 entries at phase 0 and
       4 at half a cycle.
     - PASS (96 s, 52 s)
   * - ``vlink_cover_induct_phase0`` (``make formal``)
     - 64 steps
     - A chosen response flit leaves the link pair on each side in step
       53, under the assumption the induction adds.
     - PASS (66 s)
   * - ``router_rsp_any`` (``make formal``)
     - 14 steps (cycles 0 to 6)
     - Reset in cycles 0 and 1. Flits enter from cycle 3, and the first
       chosen flit leaves in cycle 5. Any of the eight nodes. ``ahead_up``
       and ``ahead_down`` check that the S2 valid and VC brought out for Up
       and Down reach the output register one cycle later.
     - PASS (125 s)
   * - ``router_cover_any`` (``make formal``)
     - 12 steps
     - A chosen response flit leaves in step 11.
     - PASS (109 s)
   * - ``router_turns_prove`` (``make formal``)
     - Unbounded. k-induction (``smtbmc`` with Yices), k = 6 steps
       (3 cycles)
     - Every cycle after reset, every input, response VC and output.
     - PASS (28 s). A copy of ``bn_alloc`` whose response VC arbiters never
       move their priority fails it in the base case, in step 5.
   * - ``router_turns_cover`` (``make formal``)
     - 16 steps
     - A head granted an output VC after three grants to other VCs.
     - PASS (32 s)
   * - ``vlink_rsp_phase0``, ``vlink_rsp_half`` (``make formal``)
     - 64 steps (cycles 0 to 31)
     - Reset in cycles 0 to 3. The link comes up in about cycle 20, and the
       first flits cross a few cycles later. The bond conservation rules
       are left to the induction proofs.
     - PASS (41 s, 56 s)
   * - ``vlink_cover_phase0`` (``make formal``)
     - 64 steps
     - A chosen response flit leaves the link pair on each side.
     - PASS (65 s), in step 53
   * - ``vlink_fill_skew_half`` (``make formal``)
     - 80 steps (cycles 0 to 39)
     - ``fifo_fill`` at 6 entries, late bond, half-cycle phase.
     - PASS (13 s)
   * - ``vlink_fill_phase0``, ``vlink_fill_half``, ``vlink_fill_skew_phase0``
       (``make formal-full``)
     - 80 steps
     - ``fifo_fill`` at 5, 4 and 5 entries (section FIFO occupancy).
     - PASS (13 s, 12 s, 14 s)
   * - ``vlink_fill_reached_phase0``, ``vlink_fill_reached_half``,
       ``vlink_fill_reached_skew`` (``make formal-full``)
     - 80 steps
     - Cover of 5 entries at phase 0, 4 at half a cycle and 6 with a late
       bond at half a cycle.
     - PASS (48 s, 38 s, 57 s), reached in steps 49, 46 and 53
   * - ``vlink_rsp_skew`` (``make formal``)
     - 64 steps
     - Flit properties with the late bond at the half-cycle phase.
     - PASS (40 s). The bond conservation rules run in
       ``vlink_bond_skew`` (``make formal-full``), which passes to 64 steps
       (204 s).
   * - ``router_full_node0_eager`` (``make formal-full``)
     - 18 steps (cycles 0 to 8)
     - The router at node 0 with every receiver draining at once
       (``EAGER_ALL``), so ``chosen_progress`` covers every class. Flits
       enter from cycle 3, so no flit can wait the response bound within
       the depth, and no bound for requests is derived. A 9-flit
       packet, whose ninth flit can leave in about cycle 14 (step 28), does
       not enter and leave whole within the depth.
     - PASS (128 s, after the write pointer moved a cycle earlier). On the
       tree before that change, step 19 did not finish in a further 13
       minutes with ``abc bmc3`` or 4 minutes with Bitwuzla. Step 19 is
       about the first in which a flit can have waited 6 cycles, so
       ``chosen_progress`` starts to constrain there, and
       ``router_safety_node0`` leaves it out to go deeper.
   * - ``router_safety_node0`` (``make formal-full``)
     - 22 steps (cycles 0 to 10)
     - The router at node 0 with free receivers, every property but
       ``chosen_progress`` (``smtbmc`` with Bitwuzla). A 9-flit packet's
       ninth flit can leave in about cycle 14 (step 28), so it does not
       enter and leave whole within the depth.
     - No failure in 22 steps (about 25 minutes), then stopped, on the
       tree before the write pointer moved a cycle earlier.
   * - ``router_rsp_only_node0`` (``make formal-full``)
     - 22 steps (cycles 0 to 10)
     - The router at node 0 with responses only (``RSP_ONLY``), every
       property, ``chosen_progress`` with the bound of 778 cycles, on the
       lean model with ``abc bmc3``. Flits enter from cycle 3, so no flit
       can wait its bound within the depth. A 9-flit packet's ninth flit
       can leave in about cycle 14 (step 28), so it does not enter and
       leave whole within the depth.
     - PASS (864 s, 781 s of CPU). With the earlier bound of 6 cycles it
       failed in step 21 (section Response bound of one router).
   * - ``router_rsp_whole_node0`` (no list)
     - 30 steps (cycles 0 to 14)
     - As ``router_rsp_only_node0``, deep enough for a 9-flit packet to
       enter and leave whole. No flit can wait its bound within the depth.
     - Undecided, so not a pass. ``abc bmc3`` passed steps 0 to 22 in 13
       minutes and had not finished step 23 after 30 minutes more, when
       the run was stopped.
   * - ``router_rsp_only_node0`` in ``prove`` mode (a copy of
       ``router.sby``)
     - k-induction, k = 8 steps
     - An attempt to prove the responses-only router by induction, with
       ``smtbmc`` and Bitwuzla.
     - FAIL in the induction step after 4 minutes, the base case passing.
       15 assertions of the link monitors fail from states that no run from
       reset reaches (``credit_bound``, and ``write_on_req0`` on an output
       at the mesh edge). The router harness has none of the invariants
       that would rule such states out.
   * - ``router_cover_ninth_rsp_node0`` (no list)
     - Steps 27 to 34
     - Cover of the ninth flit of a chosen response leaving, on the same
       model, with ``smtbmc`` Yices checking from step 27.
     - Not reached. Step 27 was not decided in 13 minutes, and the run was
       stopped. A run that checked every step from 0 took 7 minutes to
       reach step 21.
   * - ``mesh_bmc`` (``make formal-full``)
     - 17 steps (cycles 0 to 8)
     - Reset in cycles 0 and 1, and flits enter the routers from cycle 3. The
       vertical links come up in about cycle 19, so no flit crosses a tier
       within the depth, and no 9-flit packet crosses even one router.
     - No failure in steps 0 to 16, from a copy of ``mesh.sby`` with a
       larger depth, ``smtbmc`` with Yices, one process at a load average
       of about 18. The model took 8 minutes 24 seconds to build, and the
       solver had spent 36 minutes 35 seconds when the run was stopped,
       5 minutes 32 seconds into step 17. The depth in ``mesh.sby`` is the
       one that passed.

Each clock cycle takes two solver steps, because the proofs run with
``multiclock on``. The times above are from this tree, with each proof run
through ``scripts/formal.sh`` or ``sby`` one or two at a time on the shared
8-core machine at a load average of 13 to 19, after the write pointer was
moved a cycle earlier, and are in wall time. The router and link pair
proofs spend most of their time building the model. ``make formal`` ran
as a whole with two proofs at a time (``FORMAL_JOBS=2``) in 5 minutes 1
second, and all 12 of its proofs passed. ``router_turns_prove`` and
``router_turns_cover`` were added to ``make formal`` later and run alone
through ``scripts/formal.sh``, and ``make formal`` was not run as a whole
again. ``make formal-full`` was not run as a whole on this tree.
``router_safety_node0`` ran on the tree before that change, from a copy of
its ``.sby`` file with a larger depth, and the depth in the repository is
the one it passed. ``mesh_bmc`` ran on this RTL.

The tasks in ``mode prove`` are proofs by k-induction and hold in every
cycle after reset. The base case checks k steps from reset, and the
induction step shows that any k consecutive steps in which every assertion
holds are followed by a step in which they hold too. The output stage
closes with its own properties and a few invariants that tie the harness's
view of each output VC to the unit's registers (``s2_tracks``,
``open_follows``, ``reg_whole``, ``s2_whole``, ``owner_single``). The link
pair needs more, all written as assertions in ``bn_fv_vlink`` under
``INDUCT``: each synchronizer stage of the write pointer, the read pointer
and every credit counter is at most one step behind the one before it, the
sign flags of the owe count match it, the sender's copy of the router's
credits matches the router, and the bring-up after reset follows its
timing (primed after 10 cycles, out of the down state after 12, up after
16, the edge filter never near its limit). The sender's copy of the
router's credits is one higher than the router's own count while a flit of
that VC sits in the output register, because the router spent the credit
in S2. A FIFO slot claimed from S2 is the slot just below the write
pointer, it belongs to exactly the flit in the output register, and the
far end's synchronized write pointer has not yet passed it
(``entry_kept``, ``claim_stored``, ``claim_slot``, ``claim_unseen``). The
simulation forms of the local ones are ``a_owe_sign``, ``a_link_state``,
``a_claim_flit``, ``a_claim_stored`` and ``a_claim_slot``
(``bn_vlink_chk``) and
``a_busy_owned``, ``a_owner_single`` and ``a_count_within_depth``
(``bn_xbar_out_chk``).

Every other proof is bounded. A bounded proof shows that no trace of that
many steps from reset breaks a property. ``chosen_progress`` is checked
only for flits that enter early enough for ``BOUND`` cycles to pass within
the depth. In ``router_rsp_any`` no flit can wait its bound: flits enter
from cycle 3 and the depth ends in cycle 6. In the link pair proofs it
holds for flits that enter in the first cycles of traffic.

With ``SKEW`` the link pair harness delays every bond field by half a cycle
except the FIFO entry. The receiver's read pointer selects the far entry
without a register, and the specification allows the pointer and the entry
it selects one cycle of the reading tier together, so the pointer takes the
half cycle and the entry comes back at once. The flit that the receiver
offers its router then settles half a cycle after the rising edge, and the
monitor on that link judges it only in the step before each rising edge,
where the router samples it.

An earlier harness delayed the entry as well, and ``vlink_rsp_skew`` failed
in step 58 (``packet_body`` on tier B's link toward its router). The trace,
replayed with ``smtbmc``, shows tier B offer entry 0 (a REQ0 head) from step
56, take it at its rising edge in step 58 and move its read pointer to 1 in
that step, while the entry it offered in step 58 was still entry 0. The new
pointer reaches tier A one step later, and the entry it selects reaches tier
B one step after that, in the step of tier B's next edge. That edge samples
the step before it, so it too would take entry 0, and the head would reach
the router twice. The round trip takes a full cycle, which the bond timing
does not allow, so the failure was a limit of the harness and not a fault of
the RTL. With the entry on time the replay still failed in step 58, the step
of the edge itself, before the new entry had crossed, which is why the
monitor now skips that step. The ``fill`` tasks read only the pointers,
which are late as before.

FIFO occupancy
~~~~~~~~~~~~~~

The ``fill`` tasks find the largest occupancy of the crossing FIFO as its
sender sees it (cover point CP-LK-05). Each is a bounded check of
``fifo_fill`` with ``FILL_MAX`` set per task.

Each task sets the checked bound with ``FILL_MAX``. A ``PASS`` means that no
trace within the depth (80 steps, cycles 0 to 39, with the link up from
about cycle 20) exceeds it.

.. list-table::
   :header-rows: 1
   :widths: 28 16 16 14 26

   * - Task
     - Tier phase
     - Bond
     - ``FILL_MAX``
     - Result
   * - ``vlink_fill_phase0``
     - 0
     - on time
     - 5
     - PASS (13 s)
   * - ``vlink_fill_half``
     - half
     - on time
     - 4
     - PASS (12 s)
   * - ``vlink_fill_skew_phase0``
     - 0
     - half a cycle late
     - 5
     - PASS (14 s)
   * - ``vlink_fill_skew_half``
     - half
     - half a cycle late
     - 6
     - PASS (13 s)
   * - ``vlink_fill_reached_phase0``
     - 0
     - on time
     - cover of 5
     - PASS (48 s), reached in step 49
   * - ``vlink_fill_reached_half``
     - half
     - on time
     - cover of 4
     - PASS (38 s), reached in steps 46 and 47
   * - ``vlink_fill_reached_skew``
     - half
     - half a cycle late
     - cover of 6
     - PASS (57 s), reached in step 53

The write pointer advances as the flit enters the router's output register,
a cycle before the entry is written, so the sender counts a claimed slot
as occupied from that edge. At phase 0 the largest occupancy is 5 entries.
At half a cycle it is 4. A cover of 5 there was not reached in 80 steps
(188 s), and 4 is proved by induction. With a late bond at half a cycle, 6 entries are reached and
no trace of 80 steps passes 6. A run of the drifting harness with
``FILL_MAX`` at 5 failed in step 63 before the pointer moved, so drift also
reaches 6 entries there. It has not been run since, and whether drift can
reach 7 was not run to a useful depth, because the drifting harness takes
minutes per step past step 50. The largest occupancy found is therefore
still 6 entries, ``a_fill_max`` checks 6, and cover point CP-LK-05 asks
for 6. At phase 0 and half a cycle with the bond on time,
``vlink_prove_phase0`` and ``vlink_prove_half`` prove ``fifo_fill`` at 5
and 4 entries by induction, so there the bound holds in every cycle, not
only to 80 steps. The FIFO keeps its eight entries, for the reasons given
in the Design Document (section Cost network).

Unit proofs
~~~~~~~~~~~

The input port, the allocator and the route function are each proved alone
and without a depth bound, in SymbiYosys ``prove`` mode (k-induction). A
unit's neighbors are replaced by free inputs restricted to the rules that
those neighbors keep at the unit's ports. Every strengthening invariant that
the induction needs is itself an assertion of the proof, so it holds from
reset on like any other property. An invariant over the unit's own state is
also a concurrent assertion in the unit's bound checker
(``rtl/chk/bn_inport_chk.sv``, ``rtl/chk/bn_alloc_chk.sv``) and runs in every
simulation that contains the unit. The formal forms are immediate
assertions of one expression each.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Harness
     - File and tasks
     - Design under proof
   * - ``bn_fv_inport``
     - ``inport.sby``: ``horiz_prove``, ``vert_prove``, ``local_prove`` and
       a ``_cover`` task for each
     - One ``bn_inport`` in each of its three tile forms: horizontal
       (``DEPTH`` 5), vertical (``DEPTH`` 8, ``CREDIT_REG`` 0) and the split
       Local input (``SPLIT`` 1)
   * - ``bn_fv_alloc``
     - ``alloc.sby``: ``prove``, ``cover``, ``switch_prove``,
       ``switch_cover``
     - One ``bn_alloc`` with every input free in every step, except that
       the ``switch`` tasks hold the chosen input's granted VCs ready
   * - ``bn_fv_route``
     - ``route.sby``: ``prove``
     - ``bn_route`` against a routing model written from the Interface
       Specification (section Routing)

Clock gates
^^^^^^^^^^^

The input port and allocator proofs run with ``multiclock on`` and the
library's own clock gate (``rtl/lib/bn_clk_gate.sv``), as the router and
link pair proofs do, and no formal model of the gate is used. The clock
toggles in every solver step, so a cycle takes two steps. Yosys turns the
gate's latch into a register that follows the enable while the clock is low
and holds while it is high. The gated clock therefore rises exactly at a
rising edge of the clock whose low phase ended with the enable high, and a
gated register then samples the values of that same low phase, as the
silicon does. Because the proof runs the gate's own RTL rather than a
model, an enable that misses a needed edge fails a property instead of
being abstracted away. The cost is twice the steps for the same number of
cycles.
Free inputs may change in every step, but every register samples only the
values of the step before a rising edge.

Input port
^^^^^^^^^^

The harness stands in for the sender and the allocator:

* The sender keeps its credits per VC (credits received less flits sent)
  and sends on a VC only with a credit. A flit is a head exactly when no
  packet is open on its VC. Tails are free, so packets have any length.
* On the split Local input each half carries only the VCs of its own
  class.
* ``restart_i`` (sender down) is raised only while the VC is empty and
  between packets on both sides, never together with ``advertise_i`` or
  ``repay_i`` and never with a flit on that VC. The sender then loses its
  credits.
* The vertical form drives only a flag per VC that slots are owed, and the
  router adds the slot that S1 frees (Design Guide). Its sender
  therefore receives a credit in every cycle with the flag set or a read of
  that VC, and the form ignores ``restart_i``, ``advertise_i`` and
  ``repay_i``.
* The allocator grants only a VC that has a flit.
* ``advertise_i`` and ``repay_i`` are otherwise free. The node, routing
  mode and selection mode are free constants, and the output credit counts
  and ranks are free in every step. They steer only the output that is
  chosen, and no property below depends on it.
* One flit on one VC (both free) carries a mark in payload bit 25
  (``hdr.tag[0]`` on a head). The harness counts the flits of that VC
  ahead of it and records its head and tail bits. Because the choice is
  free, a property of the marked flit holds for every flit.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Property
     - Rule
     - Concurrent SVA in simulation
   * - ``inport_slots_conserved``
     - Per VC, the sender's credits, the occupied slots, the owed slots and
       a credit in the return register add up to the depth, and neither the
       sender's credits nor the owed slots exceed it.
     - ``a_slot_total`` and ``a_count_max`` (``bn_inport_chk``), and
       ``a_credit_conserved`` (``bn_credit_chk``) with the real sender
   * - ``inport_credits_match_reads``
     - Since reset or the last restart, the depth plus the flits read less
       the credits returned equals the owed slots plus a credit in the
       return register, and no credit leaves while none is owed.
     - ``a_credit_conserved``
   * - ``inport_owed_flag``
     - In the vertical form, from the second cycle after reset, the credit
       output of a VC is set exactly while slots are owed.
     - ``a_owed_flag``
   * - ``inport_read_credit``
     - In the horizontal and split Local forms, a read of a VC whose sender
       is advertised to and not restarting returns a credit in the next
       cycle.
     - None (the input port's checker has no form of it yet)
   * - ``inport_stored_match``
     - The occupied count equals the flits written less the flits read.
     - ``a_no_overflow``, ``a_no_underflow``
   * - ``inport_pointers_in_range``, ``inport_pointers_apart``
     - Both pointers stay within the VC's own slots, and their distance is
       the occupied count.
     - ``a_pointer_range``, ``a_pointer_distance``
   * - ``inport_empty_between_packets``
     - An empty VC has the same packet state on its write and read sides.
     - ``a_empty_between_packets``
   * - ``inport_packets_whole``, ``inport_front_matches``
     - The head and tail flags of the occupied slots form whole packets in
       write order, and the front registers copy the oldest slot.
     - ``a_oldest_head``, ``a_newest_tail``, ``a_slot_chain``,
       ``a_front_copy``
   * - ``inport_flags_match``
     - The head and tail bits stored in the array equal the slot flags.
     - None (storage behind the wrapper)
   * - ``inport_mark_only_tracked``, ``inport_tracked_in_slot``,
       ``inport_tracked_ahead``, ``inport_mark_once``
     - Only the marked flit's slot holds the mark, at the recorded distance
       from the read pointer, with its own head and tail bits.
     - None (the mark exists only in the harness)
   * - ``inport_exit``
     - A flit leaves at S2 exactly one cycle after every grant.
     - None
   * - ``inport_exit_mark``, ``inport_exit_tracked``
     - The leaving flit carries the mark exactly when the marked flit's VC is
       granted with no flit ahead of it, and then has its own head and tail
       bits. The flit is therefore never lost, duplicated or passed by a
       later flit of its VC.
     - None
   * - ``inport_exit_head``, ``inport_read_order``
     - A leaving flit has the head bit that the allocator saw, and a VC
       starts a packet only after the last one ended. With the order above,
       no packet is interleaved with another on its VC.
     - ``a_read_head_first``

The invariants on the array contents are in the harness only, because the
checker cannot see behind the storage wrapper (a macro under
``BN_ASAP7``). The lookahead route fields (``adm`` and ``pick`` of a head)
and the output selection are not part of these proofs.

Allocator
^^^^^^^^^

Every request, route, free flag and credit of the allocator is free in every
step, so the proof holds for any behavior of the input ports and output
units.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Property
     - Rule
     - Concurrent SVA in simulation
   * - ``alloc_input_onehot``, ``alloc_output_onehot``
     - The input and output switch arbiters grant one-hot or zero.
     - ``a_switch_onehot``
   * - ``alloc_vc_onehot``, ``alloc_vc_column_onehot``
     - Each VC arbiter grants one-hot or zero, and at most one output grants
       each input VC.
     - ``a_vc_onehot``, ``a_vc_column_onehot``
   * - ``alloc_one_grant_per_input``, ``alloc_grant_has_flit``
     - An input is granted by at most one output, exactly when it is told so,
       and only for a VC with a flit.
     - ``a_one_per_input``, ``a_grant_has_flit``
   * - ``alloc_grant_credit``
     - A flit is granted only with a credit on its output VC.
     - ``a_grant_credit``
   * - ``alloc_class_isolation``
     - A request flit leaves on the request VC of its own number and a
       response flit on a response VC.
     - ``a_vc_kind``
   * - ``alloc_vc_class``
     - An output's REQ0 or REQ1 is allocated only to a write or read
       request, a response VC only to a response, one at a time, and only
       while free with a credit.
     - ``a_alloc_free``
   * - ``alloc_owned_class``
     - An input VC that owns an output VC owns one of its own kind, and a
       request VC one of its own number.
     - ``a_owned_class``
   * - ``alloc_rsp_wait_ranked``, ``alloc_rsp_wait_bound``
     - The response VC bound below.
     - ``a_rsp_wait_ranked``, ``a_rsp_wait_bound``
   * - ``alloc_sa_masks_closed``
     - Every switch arbiter's mask holds exactly the requesters above its
       last winner (all ones after reset) (``alloc_switch_*`` only).
     - ``a_sa_masks_closed``
   * - ``alloc_sa_granted_bids``
     - An input VC granted its output VC, or bidding at the high level, that
       did not move still bids at the high level in the next cycle
       (``alloc_switch_*`` only).
     - ``a_sa_held_bids``
   * - ``alloc_sa_streak_ranked``, ``alloc_sa_other_wins_ranked``,
       ``alloc_sa_wait_ranked``, ``alloc_sa_wait_bound``
     - The switch bound below (``alloc_switch_*`` only).
     - ``a_sa_streak_ranked``, ``a_sa_other_wins_ranked``,
       ``a_sa_wait_ranked``, ``a_sa_wait_bound``

A response VC asks for an output VC when it holds a head, owns no VC, and
the output it chose has a response VC that is free and holds a credit. A
response VC that asks one output in 14 cycles in a row is granted an output
VC in one of them. Each output's response VC arbiter has 14 requesters (two
per input) and moves its priority past its winner in every cycle with a
request. The rank of a requester is the number of requesters that its
arbiter puts ahead of it. Each cycle that the chosen VC loses, the winner was
ahead of it, so its rank falls by at least one. Its run of lost cycles plus
its rank therefore never exceeds 13, which is the invariant that the
induction proves. The harness follows one response VC of one input and one
output (all three free), and the checker follows every response VC at
every output.

The VC grant holds when the switch bid of the same cycle fails, so the flit
then bids at the high level. An input VC that owns its output VC and holds
a flit with a credit bids high in every cycle until it moves, because its
input port keeps the flit until it is read and no other input VC spends the
credits of an owned output VC. The ``alloc_switch_prove`` task
(``SWITCH_BOUND``) assumes exactly that of the chosen input's VCs, and the
bound checker asserts it in simulation (``a_sa_held_bids``). Under it a VC
that bids high moves within 100 cycles (at most 99 lost), by two rank
arguments:

* While the input bids high and wins no output, its input arbiter holds
  still, so its pick changes only to a VC ahead of it. Each lost cycle moves
  the pick's output arbiter past a winner ahead of the input, so the
  input's rank there falls by at least one. The run of lost cycles plus
  that rank (at most 6) plus 6 times the pick's rank at the input (at most
  3) therefore never exceeds 24, and an input that bids high wins an output
  within 25 cycles.
* Each win of the input by another of its VCs moves the input arbiter past
  a VC ahead of the chosen one. The wins by other VCs plus the chosen VC's
  input rank therefore never exceed 3, and the chosen VC's wait is at most
  25 cycles per such win plus the present run, 3 x 25 + 24 = 99.

The proof follows one response VC of one input (both free) and holds every
VC of that input to the rule above. The bound checker follows every input
and VC, so in simulation request VCs are bounded the same way.

Route function
^^^^^^^^^^^^^^

The node, destination, input port and mode are free constants, so one
combinational proof covers every combination. The 2-bit coordinates span the
4x4x4 mesh. A minimal route never leaves the box spanned by its source and
destination, so the result also holds in every smaller mesh. The model in
``bn_fv_route`` is written from the specification and shares no code with
the RTL:

* A direction is minimal when it reduces the distance to the destination,
  and Local is minimal only at the destination.
* A turn is legal when no rule forbids it, taken as input port to output
  port from the table of turn rules (rules 1 and 2, or 4 and 5 in the even
  planes of balanced mode, and rule 3 in every plane).
* An arrival is live when the destination can still be reached over minimal
  legal hops. Ten rounds of relaxation over the 64 nodes and 7 input ports
  find every live arrival, because a minimal path has at most 9 hops.
* The expected set is {Local} at the destination, the dimension-order
  direction in XYZ mode, and otherwise every minimal direction whose turn is
  legal and whose next router is live.

The proof domain is every arrival that routing can produce: from Local, or
over a minimal hop into a live router.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Rule
   * - ``route_minimal``, ``route_legal``
     - Every member of the admissible set is minimal and, outside XYZ mode,
       a legal turn, for every input including those outside the domain.
   * - ``route_pick``
     - The pick is the lowest-numbered member of a non-empty set.
   * - ``route_xyz``
     - In XYZ mode the set is exactly the dimension-order direction.
   * - ``route_injection_live``
     - A minimal legal path exists from every node to every destination for
       a packet injected from Local.
   * - ``route_nonempty``, ``route_exact``
     - In the domain the set is never empty and equals the expected set, the
       largest set of minimal legal directions with no dead end.

Each hop in the set leads to an arrival in the domain, so by induction on
the distance every packet stays in the domain, every hop is minimal and
legal and no choice leads to a dead end. The route testbench
(``dv/unit/route``) checks the same by enumeration against the routing
model in ``dv/model``.

Results
^^^^^^^

The unit proofs run in ``make formal``. The times below are the wall times
of one ``make formal`` run of these nine proofs alone, two at a time, on the
8-core machine at a load average of about 38. A proof in ``prove`` mode
holds at every depth. The depth given for it is the induction window, in
solver steps. A cover task passes only when every cover statement is
reached within its depth. The ``alloc_switch`` tasks were run later, alone
through ``sby`` beside one other proof at a load average of about 18, so
their times are from that run. With ``inport_read_credit`` added, the
three ``_prove`` tasks of the input port were run again the same way and
passed in 19 s, 29 s and 17 s.

.. list-table::
   :header-rows: 1
   :widths: 26 26 24 24

   * - Task
     - Mode and engine
     - Depth
     - Result
   * - ``route_prove``
     - ``prove``, ``smtbmc`` Yices
     - 1 step
     - PASS (69 s)
   * - ``alloc_prove``
     - ``prove``, ``smtbmc`` Yices
     - 4 steps (2 cycles)
     - PASS (237 s)
   * - ``alloc_cover``
     - ``cover``, ``smtbmc`` Yices
     - 16 steps (cycles 0 to 7)
     - PASS (142 s), both reached by step 9
   * - ``alloc_switch_prove``
     - ``prove``, ``smtbmc`` Yices
     - 8 steps (4 cycles)
     - PASS (274 s, 116 s of CPU)
   * - ``alloc_switch_cover``
     - ``cover``, ``smtbmc`` Yices
     - 30 steps (cycles 0 to 14)
     - PASS (142 s), reached in step 21
   * - ``inport_horiz_prove``
     - ``prove``, ``smtbmc`` Bitwuzla
     - 4 steps (2 cycles)
     - PASS (27 s)
   * - ``inport_vert_prove``
     - ``prove``, ``smtbmc`` Bitwuzla
     - 4 steps (2 cycles)
     - PASS (49 s)
   * - ``inport_local_prove``
     - ``prove``, ``smtbmc`` Bitwuzla
     - 4 steps (2 cycles)
     - PASS (31 s)
   * - ``inport_horiz_cover``
     - ``cover``, ``smtbmc`` Yices
     - 30 steps (cycles 0 to 14)
     - PASS (45 s)
   * - ``inport_vert_cover``
     - ``cover``, ``smtbmc`` Yices
     - 30 steps (cycles 0 to 14)
     - PASS (35 s)
   * - ``inport_local_cover``
     - ``cover``, ``smtbmc`` Yices
     - 30 steps (cycles 0 to 14)
     - PASS (46 s)

The input port covers reach a marked flit that leaves behind at least two
flits of its VC, a full VC, and a restart after the marked flit has left
(in the vertical form, which ignores restarts, only the last). The
allocator covers reach a response VC granted after losing three cycles in a
row, and the switch grant of a response VC that owns its output VC.
``alloc_switch_cover`` reaches a response VC that moves after bidding at
the high level for at least 8 cycles.

Before the vertical form's credit output became an owed flag, the input port
proofs also passed with ``smtbmc`` Yices at a window of 6 steps, but the
vertical form then took 343 s, against 41 s with Bitwuzla at 4 steps. A copy of the port that loads the front flags from the wrong
slot, and one that reads the array one slot ahead, each fail
``inport_horiz_prove`` in the induction step. A copy of the route function
with the destination column's parity inverted in its test for East fails
``route_prove`` in the base case.

Composition of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh rules are proved piece by piece. Each unit or link is proved alone,
with the rules its neighbors keep at the shared wires taken as assumptions,
and each such assumption must in turn be a property proved of the
neighbor. A rule proved by induction holds in every cycle after reset, not
only to a depth.

The table lists every assumption at a boundary, the unit that keeps it and
the proof that discharges it. The Unit proofs section gives the input
buffer, allocator and route proofs. An assumption that section does not
list is not discharged.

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
   * - A flit is granted on VC v only while the output counts a credit for
       v, or on Up and Down a credit arrives in that cycle
       (``grant_credit``)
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
     - Allocator unit proof (one-hot grants).
   * - The flit read in S2 is the one granted in S1, with its head and tail
       flags (``read_matches``)
     - ``xbar_out_prove``
     - ``bn_inport``
     - Not discharged by a proof. In simulation, ``a_tail_matches``.
   * - A receiver returns a credit only while it holds one, so the link's
       returned credits less its flits never pass the depth
       (``credit_held``)
     - ``xbar_out_prove``
     - ``bn_inport``, ``bn_vlink``, both NIs
     - Horizontal inputs: input buffer unit proof, and
       ``credit_conserved_in`` to 14 steps. Up and Down:
       ``vlink_prove_phase0`` and ``vlink_prove_half``, whose
       ``credit_conserved_bond`` holds the router's credits to 8. The NIs:
       not discharged by a proof.
   * - The router sends on Up or Down only with a credit, and keeps each
       VC's packets whole (formal source of the link pair)
     - ``vlink_prove_*``
     - ``bn_xbar_out``
     - ``xbar_out_prove`` (``credit_spend``, ``packet_head`` and
       ``packet_body`` on the vertical outputs).
   * - The S2 valid and VC brought out for Up and Down reach the output
       register one cycle later (register stage of the link pair harness)
     - ``vlink_prove_*``
     - ``bn_xbar_out``, and the tile's clamp between router and link
     - ``ahead_up`` and ``ahead_down`` in ``router_rsp_any``, to 14 steps.
       The clamp is in no proof. In simulation, ``a_claim_flit``.
   * - The router input holds its depth and returns one credit per flit it
       drains, never more (formal receiver of the link pair)
     - ``vlink_prove_*``
     - ``bn_inport``
     - Input buffer unit proof, and ``credit_conserved_in`` to 14 steps.
   * - A vertical router input returns its whole depth after reset, one
       credit per VC a cycle (``input_advertises``)
     - ``vlink_prove_*``
     - ``bn_inport`` (advertising is tied on for Up and Down)
     - Not discharged by a proof.
   * - A head carries a destination and route fields that a legal minimal
       route gives at that input
     - ``router_*``, ``vlink_*``
     - ``bn_route`` in the upstream router
     - Route unit proof, and the exhaustive route testbench.
   * - The initiator accepts every response flit at once and returns its
       credit, because it reserved reorder-buffer and read-data space before
       it issued (response receivers drain)
     - every ``chosen_progress``
     - ``bn_ni_init``
     - Not discharged. It is the stated assumption of the response bound.
   * - A sender of an open response packet sends its next flit in every
       cycle in which it holds the credit (response sources are eager)
     - every ``chosen_progress``
     - ``bn_ni_tgt`` at injection, the upstream router inside the mesh
     - Not discharged as stated. Inside the mesh the upstream router sends
       such a flit within 100 cycles (``alloc_switch_prove``) rather than
       at once. At injection it is not discharged, because no proof covers
       ``bn_ni_tgt``.
   * - An input VC granted its output VC, or bidding at the high level,
       keeps its flit and the credit of its output VC until it moves
       (``alloc_sa_granted_bids``)
     - ``alloc_switch_prove``
     - ``bn_inport`` (the flit) and ``bn_xbar_out`` (the credit)
     - Input buffer unit proof (``inport_stored_match``, a flit leaves only
       when read) and ``xbar_out_prove`` (``vc_owned``, ``credit_held_out``,
       so only the owner spends an owned VC's credits). In simulation,
       ``a_sa_held_bids``.
   * - A head's chosen output is one of the seven ports
     - ``alloc_switch_prove``
     - ``bn_inport`` with ``bn_route``
     - Route unit proof (``route_pick``, ``route_nonempty``). In simulation,
       ``a_sa_owned_port``.

The proofs also share three limits rather than assumptions: power
management is held Active, each end is reset once at the start, and the
link pair proofs by induction cover phase 0 and half a cycle without skew
or drift.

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
proofs section discharges the input buffer's and the allocator's rows
above, and within the limits above. Inside a router, from the input buffer
to the crossbar, they rest on the input buffer unit proof and on the
bounded router proof.

Response bound on the 2x2x2 mesh
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A minimal route in the 2x2x2 mesh has at most three hops (the diameter),
so it crosses at most four routers and at most one vertical link pair. A
router's bound is measured from the flit on its input link to the flit on
its output link, which is also the next router's input, so the per-hop
bounds add with nothing between them.

Inside one router a response flit waits at four points. The proofs bound
each of them given the conditions in the second column, in cycles:

.. list-table::
   :header-rows: 1
   :widths: 30 34 12 24

   * - Wait
     - Condition
     - Bound
     - Proof
   * - A head asks its chosen output for a response VC
     - A response VC of that output is free and holds a credit in every
       cycle of the wait
     - 14
     - ``alloc_prove`` (``alloc_rsp_wait_bound``)
   * - A flit that owns its output VC bids for the switch
     - The flit is at the front of its VC and the output VC holds a credit
     - 100
     - ``alloc_switch_prove`` (``alloc_sa_wait_bound``)
   * - The switch grant reaches the next router's input link
     - None
     - 2
     - Input buffer proof (``inport_exit``, S2 a cycle after the grant).
       The output register a cycle later is in no proof by induction
       (``ahead_up`` and ``ahead_down`` check it on Up and Down to 14 steps).
   * - The flit's credit returns to the upstream sender
     - The sender is awake
     - 1 after the read
     - Input buffer proof (``inport_read_credit``) on horizontal and Local
       inputs. On Up and Down the router adds the read strobe to the owed
       flag, which no proof checks.

The conditions couple the routers. An output VC regains a credit only when
the next router reads a flit of that VC, and it becomes free only when the
packet that owns it has sent its tail, whose flits may still be upstream.
The initiator's reservation ends the chain at the mesh edge, because a
response receiver there accepts every flit and returns its credit at once.
That is the one assumption the bound states. A mesh bound has to be built
from the table by following these credits and VC releases from the
initiator back along every route. That argument has not been written out,
no closed form of the bound has been derived, and three of its pieces are
still not proved:

* The link pair's bound of 9 cycles of the receiving tier holds only to its
  depth of 64 steps (``vlink_rsp_phase0``, ``vlink_rsp_half``).
* ``bn_ni_tgt`` sends the next flit of an open response packet whenever it
  holds a credit. It injects only whole packets, but no proof covers the
  target NI.
* The credit of a flit read from Up or Down leaves in the cycle of the read.

The figure of 33 cycles (4 x 6 + 9) in earlier versions of this plan
added a router bound of 6 cycles, which does not hold (section Response
bound of one router). No mesh figure is given until the mesh argument above
is written out from the router bound below.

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

Each cover point is an SVA ``cover property`` or a testbench counter.
The cover properties are in ``dv/coverage`` and are bound into the RTL
only in the coverage builds. ``CP-NI-02`` and ``CP-NI-03`` are the release
counters that ``tb_ni_init`` prints. ``dv/coverage/cover_points.txt``
names the source of each, and ``make coverage`` prints every count and
fails on a point that is 0 or missing from the output. The named test is
the one written to reach the point, but the count is summed over every
coverage run. The cover properties of the bound checkers in ``rtl/chk/``
are judged the same way.

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - ID
     - Event
     - Test
   * - CP-AX-01
     - A same-ID read response arrives out of order and is held
     - ni_init ``ni_init_basic``, mesh ``random_fill``
   * - CP-AX-02
     - AR or AW stalled with every slot of its kind in use
     - ni_init ``ni_init_full``
   * - CP-AX-03
     - NI-generated DECERR waits behind an older request of its ID
     - ni_init ``ni_init_errors``
   * - CP-AX-04
     - W valid before its AW is accepted
     - ni_init ``ni_init_backpressure``
   * - CP-AX-05
     - Exclusive access completed OKAY
     - ni_pair ``ni_pair_random_1``
   * - CP-NI-01
     - Slice holds AWREADY until WVALID
     - ni_tgt ``ni_tgt_aw_after_w_1``
   * - CP-NI-02
     - Release of an ID's only slot in the cycle the same ID allocates
     - ni_init ``ni_init_same_id_alloc_release``
   * - CP-NI-03
     - An ID released in two consecutive cycles
     - ni_init ``ni_init_release_pick``
   * - CP-LK-01
     - A VC's credit count reaches zero and recovers
     - router ``router_saturated``
   * - CP-LK-02
     - A downstream VC holds one packet's tail and the next packet's head
     - router ``router_stream``
   * - CP-LK-03
     - Poisoned tail on a write request and on a read response
     - vlink ``reset_low``, mesh_small ``tier_reset_1``
   * - CP-LK-04
     - Bring-up with flits still in the receiver's VCs
     - vlink ``reset_half``
   * - CP-LK-05
     - Vertical FIFO at its largest occupancy as the sender sees it, 6
       entries. Seven and eight are left out because the link pair proof
       ``vlink_fill_skew_half`` (section FIFO occupancy) finds no trace that
       reaches them
     - vlink ``reset_skew_high``
   * - CP-RT-01
     - Adaptive selection takes a port other than the pick
     - router ``router_balanced_buffer``
   * - CP-RT-02
     - A selection tie resolved to the pick
     - router ``router_balanced_buffer``
   * - CP-RS-01
     - AXI request presented in the first cycle after reset
     - mesh_small ``tier_reset_0``, ni_pair ``ni_pair_reset``
   * - CP-RS-02
     - Stale response discarded
     - mesh_small ``reset_stale_read_src``
   * - CP-RS-03
     - Poisoned response with the current epoch answered SLVERR
     - ni_init ``ni_init_poison``
   * - CP-RS-04
     - Reset event seen by a tier already in recovery
     - recover ``recover_stack``
   * - CP-C2
     - A 9-flit write waits behind saturated reads while the initiator's
       reorder buffer is full
     - mesh ``write_behind_reads``

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults over the ten units,
drawn by ``make mutants-draw`` as described in ``dv/mutants/README.rst``.
Every row is marked for CI, and ``make mutants-ci`` runs each fault against
the tests its row names. A row passes when its fault is killed, or when it
survives and its status is ``equivalent`` (M24, proved by the Yosys SAT
miter in ``dv/mutants/eqy``) or ``waived`` with a reason (M03 and M14).

The shared modules (``bn_due_count``, ``bn_sticky_hold``,
``bn_ni_init_slot_pick`` and ``bn_ram_macros``) moved faulted lines, but the
old text of every row still occurs exactly once in its file. No row left the
table, and every unit still has its three rows, so the draw was not run
again and 30 rows remain. Only the 17 rows whose testbenches contain a
changed file were run again after that change (``scripts/mutants_run.sh
--ci`` with ``MUTANTS`` set to M01, M03, M10, M11, M13 to M18, M20 to M24,
M27 and M28). All 17 passed: 14 faults were killed, M03 and M14 survived as
waived, and M24 survived as proved equivalent. The other 13 rows build from
unchanged sources and were not run again.

Not built yet
-------------

The following are planned but are not run in this version, and each is on
the known-issues list:

* Formal on the 2x2x2 mesh: the mesh harness is checked only to a shallow
  bounded depth, and every proof of the router and of the link pair is
  bounded (section Formal proofs).
* The 4x4x4 power-off runs and soak runs in ``dv/top/mesh/tests_full.txt``
  (``make test-full``) are run by hand, not on every landing. Their state is
  in the known-issues list.
