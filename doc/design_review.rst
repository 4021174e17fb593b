Design Review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show, each with its failing
case. Later changes to resets, link sessions, the register block and
power-off were reviewed the same way. Each table below gives the finding, its
severity, the fix or the reason for none, the tests that cover it and their
result.

A covering test is named by its testbench (``dv/unit/<name>`` or
``dv/top/<name>``) and its line in that folder's test list, and "full" marks a
line of ``tests_full.txt``. Murphi runs are made by ``make model``. "Pass"
means that every covering unit testbench run passed on the present RTL. The
results of the top-level runs, of ``make model`` and of the other targets on
the present RTL are in the README (Measured results).

First review
------------

=====  ============================  ========  ==========================  ============================  ========================
ID     Failing case                  Severity  Fix or reason for none      Covered by                    Result
=====  ============================  ========  ==========================  ============================  ========================
DR-01  A router sleeps and wakes,    Serious   Every session after a       vlink ``reset_low``,          Unit runs pass. Top
       and its credit counters and             reset or wake starts both   ``reset_high``,               level: see README
       vertical gray counts restart            bond ends from zero, and    ``reset_both``; tile_pair
       while the awake neighbor's              the link reconciles the     and tile_stack
       copies do not, so a VC                  router's kept credits.      ``*_gated_neighbor``,
       overflows or traffic stalls             Sleep needs every output    ``*_both_off``; mesh_small
                                               credit home.                ``pwr_random_gate``,
                                                                           ``pwr_random_off``
DR-02  A sleeping router read as     Serious   Sleep affects selection     cost ``cost_rank``,           Unit runs pass. Top
       255 in V saturates every                only, copies keep the last  ``cost_rank_edge``,           level: see README
       cost behind it, and each                values, and every bring-up  ``cost_resend``; mesh_small
       sleep or wake causes                    resends the whole table     ``pwr_idle_gate``
       mesh-wide cost traffic
DR-03  ni_tgt waits for AW before    Serious   AW and W on independent     ni_tgt                        Unit runs pass. Top
       WVALID while the slice waits            channels                    ``ni_tgt_aw_after_w_1``,      level: see README
       for WVALID before AWREADY,                                          ``ni_tgt_aw_after_w_2``;
       and REQ0 backs up into the                                          ni_pair
       mesh                                                                ``ni_pair_aw_after_w``;
                                                                           mesh_small
                                                                           ``random_s2_errors``
DR-04  Tier 1 resets alone while a   Serious   The reset reaches every     mesh_small ``tier_reset_0``   Unit runs pass. Top
       tier-0 read response passes             tier over the bond, every   to ``tier_reset_3``,          level and Murphi: see
       through it, and later                   NI advances its epoch,      ``reset_stale_read_src``,     README
       same-ID responses block                 answers open transactions   ``reset_stale_read_dst``;
       behind the lost slot                    SLVERR in ID order and      ni_init ``ni_init_recover``;
                                               discards other epochs       recover ``recover_stack``;
                                                                           Murphi ``bn_order``
DR-05  A router gates its clock in   Serious   An arriving flit enables    pwr ``pwr_commit_gate``,      Unit runs pass. Top
       the cycle a flit arrives, or            its own capture, power-off  ``pwr_commit_off``; tile_pwr  level: see README
       ni_init injects just after              needs both NIs idle, and a  ``tile_off_sweep``;
       the power-off commit, and               wake aborts it until the    mesh_small
       the flit is lost                        off request                 ``pwr_commit_gate``,
                                                                           ``pwr_commit_off``;
                                                                           ``a_arrival_clocked``,
                                                                           ``a_commit_yields``
DR-06  Software writes XYZ while     Serious   Configuration lives only    mesh_small                    See README
       routers are off, and they               in the always-on            ``csr_mode_merge_por_1``,
       wake with a retained                    ``bn_csr``, and queued      ``csr_mode_merge_por_3``,
       balanced copy while the NIs             requests are routed again   ``csr_access``,
       route in XYZ                            after a mode change         ``mode_write_off``;
                                                                           ``a_first_hop``,
                                                                           ``a_mode_change``
DR-07  Tier 0's mode is written      Serious   Injection hold in every     mesh_small ``csr_access``,    Unit runs pass. Top
       while tier 1 carries                    tier, and a mode write      ``csr_mode_change``,          level: see README
       traffic, and a packet needs             only while every tier       ``csr_mode_reset_mid``;
       a turn the new mode forbids             reports held and idle       recover
                                                                           ``recover_mode_merge``;
                                                                           ``a_mode_write_quiet``
DR-08  The first S1 was about 31     Serious   Selection in LT, the next   router ``router_latency``,    See README. Tile timing
       gate levels, 3.3 ns against             hop's route in the cycle    mesh ``latency_modes``;       missed (Known Issues)
       2.5 ns                                  after LT, S1 allocation     ``make synth``
                                               only
DR-09  Store-and-forward writes at   Serious   A packet enters only when   ni_init ``ni_init_latency``;  Unit runs pass. Top
       ni_tgt and cut-through                  all its flits are in the    ni_tgt ``ni_tgt_latency``;    level: see README
       responses that wait on slice            NI                          mesh_small ``latency``,
       gaps break the NI budget or                                         ``latency_modes``; mesh
       hold VCs at every hop                                               ``latency_modes``
DR-10  A 64-cycle sweep leaves one   Serious   Event-driven recomputation  mesh_small and mesh           See README
       cycle of slack in the cost              with a dirty mask, one      ``cost_convergence``
       convergence bound and loses             entry a cycle
       it to pipeline and bond
       delay
DR-11  Power-off after 2,000 idle    Serious   The 2,000-cycle state is    tile_pwr ``tile_gate``,       Unit runs pass. Top
       cycles makes the first flit             clock-gating, and           ``tile_off``,                 level: see README
       wait for the power switch               power-off is a deeper       ``tile_off_fast``;
       ramp, over the 10-cycle                 state with its own          mesh_small
       budget                                  threshold                   ``pwr_idle_gate``,
                                                                           ``pwr_wake_gated``; mesh
                                                                           ``pwr_idle_gate``,
                                                                           ``pwr_wake_off`` (full)
DR-12  The tile is past the          Serious   The full tile stays the     ``make synth``, ``make pnr``  Missed (Known Issues)
       40,000-cell layout guide                target, and ``make pnr``
                                               lays it out unit by unit
                                               from one config and SDC
DR-13  The vertical credit loop was  Serious   The sender keeps the FIFO   vlink ``phase_0``,            Unit runs pass,
       9 cycles with the FIFO in               on its own clock, and the   ``phase_half``,               ``loop_drift`` known
       the receiver on a forwarded             synchronized credit count   ``phase_lag``,                failing. Top level: see
       clock                                   is compared directly        ``load_full``, ``loop_0``,    README
                                                                           ``loop_half``,
                                                                           ``loop_drift``,
                                                                           ``loop_drift_slow``;
                                                                           mesh_small ``phase_sweep``
DR-14  A hysteresis above 1 leaves   Minor     Held entries are sent once  cost ``cost_hyst_1``,         Pass
       a copy one step above the               nothing is dirty            ``cost_hyst_4``,
       hop count once the count                                            ``cost_hyst_16``
       decays
DR-15  255 meant both saturated and  Minor     Values saturate at 254,     cost ``cost_saturate``,       Unit runs pass. Top
       unavailable, so selection               255 is reserved, and the    ``cost_edge_high``,           level: see README
       fell back to the pick at the            count is clamped            ``cost_decay``; mesh_small
       target load                                                         and mesh ``cost_saturation``
DR-16  The cost table ignores the    Minor     Accepted approximation,     mesh_small and mesh           See README. Listed in
       arrival port, so it can                 listed with its measured    ``turn_corner``; ``make       the Known Issues
       advertise a path that a                 effect                      saturation``
       packet from West cannot take
       at an even column
DR-17  The fixed-pick neighbor       Minor     Only a neighbor asleep and  mesh_small and mesh           Unit runs pass. Top
       being woken was reported at             not being woken counts as   ``dr17_woken_pick``; cost     level: see README
       maximum cost, so the packet             the worst choice            ``cost_rank``
       went to a neighbor still
       asleep
DR-18  A request head that keeps     Minor     A VC bids only when its     alloc ``alloc_starve``,       Pass
       failing VC allocation                   flit can move, with round   ``alloc_fairness``
       starves the response half of            robin at both levels
       the Local port
DR-19  ``rst_n`` while a router is   Minor     After any reset ``bn_pwr``  pwr ``pwr_reset_states``;     Unit runs pass. Top
       off leaves ``bn_pwr`` Active            brings the router up by     tile_pwr ``tile_reset_off``;  level: see README
       with the router dead                    the wake sequence           mesh_small
                                                                           ``pwr_reset_gated``,
                                                                           ``pwr_reset_off``
DR-20  The NI read-data array is     Minor     The read-data array is      lib ``lib_macros``; ni_init   Pass
       written and read in one                 1R1W on macros, and         ``ni_init_full``
       cycle, and a staging buffer             staging buffers over 4,096
       is over 4,096 bits                      bits map to macros
=====  ============================  ========  ==========================  ============================  ========================

Second review
-------------

=====  ============================  ========  ==========================  ============================  ========================
ID     Failing case                  Severity  Fix or reason for none      Covered by                    Result
=====  ============================  ========  ==========================  ============================  ========================
SR-01  A write already answered      Serious   Injection held in every     Murphi ``bn_order``           See README
       SLVERR after a tier reset               tier, aborted transactions  (``EARLY_SLVERR``);
       lands later and overwrites              answered only once the      mesh_small
       newer data                              network is quiet            ``reset_write_order``
SR-02  Link bring-up that waits for  Serious   Bring-up never waits for    vlink ``reset_low``,          Unit runs pass. Top
       empty VCs deadlocks when the            empty VCs, and a VC with a  ``reset_high``,               level: see README
       reset tier sits between                 cut packet lends nothing    ``reset_half``,
       tiers exchanging reads                  until its poisoned tail is  ``reset_slow_advert``;
                                               placed                      mesh_small ``tier_reset_1``,
                                                                           ``tier_reset_2``,
                                                                           ``reset_heavy_reads``
SR-03  After a tier reset an old     Serious   A tier's ``rst_n`` also     Murphi ``bn_order``           Unit runs pass. Top
       slice response is paired                resets its initiators and   (``KEEP_SLICE``); ni_tgt      level and Murphi: see
       with a new read                         slices (integration rule)   ``ni_tgt_reset``; mesh_small  README
                                                                           ``reset_stale_read_dst``
SR-04  A lone ``por_n`` reuses an    Serious   Every tier holds injection  Murphi ``bn_order``           See README
       epoch value, so a stale                 after any reset until the   (``LOCAL_RECOVERY``);
       response could match a new              network is quiet, and the   mesh_small ``tier_por_2``,
       transaction                             mode comes from the         ``csr_mode_merge_por_1``,
                                               running tiers               ``csr_mode_merge_por_3``
SR-05  Resetting the sender's FIFO   Serious   Staged reset: ``alive``     vlink ``reset_skew_low``,     Pass
       pointer pushes a stale flit             drops first and the         ``reset_skew_high``,
       into a running tier when                pointers clear              ``reset_skew_drift``
       pointer and link-down cross             ``RST_LEAD`` cycles later
       in different synchronizers
SR-06  Waking one router needed its  Minor     A waking router brings up   tile_pair ``pair_both_off``;  Unit runs pass. Top
       powered-off neighbors, so               only links to powered       tile_stack                    level: see README
       one packet woke a whole                 neighbors                   ``stack_both_off``;
       region                                                              mesh_small ``pwr_off_path``,
                                                                           mesh ``pwr_off_path`` (full)
=====  ============================  ========  ==========================  ============================  ========================

Review of the reset and link-session changes
--------------------------------------------

=====  ============================  ========  ==========================  =================================  ========================
ID     Failing case                  Severity  Fix or reason for none      Covered by                         Result
=====  ============================  ========  ==========================  =================================  ========================
RR-01  Tier 3 leaves recovery first  Serious   A neighbor's exit report    recover ``recover_exit_race``,     Pass
       and tier 0 is reset two                 counts only after it was    ``recover_exit_race_held_late``,
       cycles later, so tier 1                 read low since the last     ``recover_exit_race_reset_late``,
       leaves while tier 0 is in               reset seen, and a reset     ``recover_lone_reset``,
       reset and its requests are              event restarts the quiet    ``recover_lone_reset_held_late``;
       dropped                                 count                       ``a_leave_no_reset``
RR-02  A tier held in reset for 100  Serious   An end leaving reset        vlink ``reset_long_hold``,         Pass
       cycles never sees the far               counts the far ``alive``    ``reset_twice``
       ``alive`` low, and the link             as already seen low
       never comes up
RR-03  A head is dropped while the   Serious   Once the sender drops a     vlink ``reset_down_head``          Pass
       link is down, the link comes            head it drops the packet
       up, and the rest of the                 up to its tail
       packet arrives with no head
RR-04  Two adjacent tiers get        Serious   The mode is merged along    recover ``recover_mode_merge``;    Unit runs pass. Top
       ``por_n``, or a tier is                 the stack with a not-known  mesh_small                         level: see README
       reset in the middle of a                value, and a tier holds     ``csr_mode_merge_por_1``,
       mode change, and tiers route            injection until the stack   ``csr_mode_merge_por_3``,
       in different modes                      agrees                      ``csr_mode_merge_rst_2``,
                                                                           ``csr_mode_reset_mid``
RR-05  Every tier sets               Minor     A tier held by              recover ``recover_mode_merge``     Pass
       ``HOLD.INJECT`` and drains,             ``HOLD.INJECT`` and idle
       but a tier outside recovery             counts as quiet
       reports busy, so no ``MODE``
       write is accepted
RR-06  After a far reset the credit  Minor     The specification states    vlink ``reset_low``,               Pass
       sum at the Up port stays                the vertical form of both   ``reset_high``, ``reset_both``
       below the depth until the               invariants                  with ``bn_vlink_chk``
       new session, so a checker
       from the general rule fails
       a correct design
=====  ============================  ========  ==========================  =================================  ========================

Register block and mode changes
-------------------------------

These faults were found while the register block and the mode changes were
designed, and the changed plan was not reviewed again.

=====  ============================  ========  ==========================  ================================  ========================
ID     Failing case                  Severity  Fix or reason for none      Covered by                        Result
=====  ============================  ========  ==========================  ================================  ========================
MR-01  Software clears the hold      Serious   Each NI queue recomputes    ni_init ``ni_init_mode_change``;  Pass
       after a ``MODE`` write while            its stored route fields     ``a_first_hop``
       an NI still queues a request            after a mode change, with
       routed in the old mode                  injection held until the
                                               sweep ends
MR-02  A one-cycle ``por_n`` pulse   Minor     The sequencer hold always   recover ``recover_por_pulse``     Pass, and also without
       on an end tier released the             ends at 2 x ``RST_LEAD``                                      the fix
       link reset short of the 2 x
       ``RST_LEAD`` that recovery
       relies on
MR-03  On a whole-stack ``por_n`` a  Serious   A tier with no mode takes   recover                           Pass
       middle tier takes the reset             the reset value whenever    ``recover_mode_merge_busy_late``
       value first but reports 3               it leaves recovery with 3
       both ways, and its neighbors            from both sides
       hold injection for ever
=====  ============================  ========  ==========================  ================================  ========================

Review of the power-off handshake
---------------------------------

The cases worked were a wake and a commit in one cycle at both ends of a link,
two neighbors committing together, a neighbor waking while a router drains, a
tier reset beside a router that is Off or Waking, a mode write while routers
are Off, cost entries toward a sleeping neighbor, credits in flight at the
commit, a path through two routers that are Off, the NIs of a router that is
Off, and a power controller that answers at once or late. Only the cases below
fail on the plan.

=====  ============================  ========  ==========================  ============================  ========================
ID     Failing case                  Severity  Fix or reason for none      Covered by                    Result
=====  ============================  ========  ==========================  ============================  ========================
DR-21  Two 9-flit writes reach a     Serious   A receiver keeps returning  mesh_small                    See README
       router that raised ``sleep``            the credit of every flit    ``drain_abort_writes``
       before the bond showed it.              that a sleeping sender put
       The target NI returns no                into it, and every
       credit while ``sleep`` is 1,            ``hold`` stays 1 until the
       ``sleep`` never falls, and              far ``sleep`` falls
       both writes hang.
DR-22  Tier 2 is reset while tier 1  Serious   Recovery takes its idle     mesh_small                    Unit runs pass. Top
       is Off, and recovery waits              test from the tile idle     ``reset_beside_off``;         level: see README
       for links that nothing wakes            rule, so a link down        tile_stack
                                               beside a sleeping end is    ``stack_reset_beside_off``
                                               idle
=====  ============================  ========  ==========================  ============================  ========================

Resets at the ports
-------------------

No port may accept a transfer while the logic behind it is in reset, and every
reset must be tested alone, in mid-traffic, with an access in the first cycle
after it ends. The link reset has no pin of its own. It leads the core reset
by ``RST_LEAD`` cycles within every ``rst_n`` and ``por_n``, so the runs below
also cover it. The tile_pwr runs pass on the present RTL, and the results of
the other runs are in the README.

=======================  =============================================================================================
Reset                    Covered by
=======================  =============================================================================================
``rst_n`` of one tier    mesh_small ``reset_first_rst_1``, ``tier_reset_0`` to ``tier_reset_3``,
                         ``rst_ports_rst_0`` to ``rst_ports_rst_3``, ``rst_ports_random_rst_1``,
                         ``reset_alone_rst_0``, ``reset_alone_rst_2``, ``reset_alone_rst_3``,
                         ``reset_skew_pulse_rst_busy``, ``csr_access``; regs ``regs_access``; mesh ``tier_reset_0`` to
                         ``tier_reset_3``, ``local_recovery`` (full)
``por_n`` of one tier    mesh_small ``reset_first_por_2``, ``tier_por_2``, ``rst_ports_por_0`` to
                         ``rst_ports_por_3``, ``rst_ports_random_por_2``, ``reset_alone_por_0``,
                         ``reset_alone_por_1``, ``reset_alone_por_3``, ``reset_skew_por_tier_busy``,
                         ``csr_mode_merge_por_1``, ``csr_mode_merge_por_3``; mesh ``reset_skew_por_tier_busy``,
                         ``local_recovery_por`` (full)
``rst_n`` of every tier  mesh_small ``reset_first_rst_all``, ``full_reset``, ``reset_skew_rst_all_busy``; mesh
                         ``full_reset``, ``full_reset_soak`` (full)
``por_n`` of every tier  mesh_small ``reset_first_por_all``, ``poweron_first_access``, ``reset_skew_poweron_*``;
                         recover ``recover_poweron``, ``recover_poweron_seq``; mesh ``reset_first_por_all``,
                         ``poweron_first_access``, ``poweron_first_access_all``; the ``first_cycle`` runs of noc_elab,
                         noc_elab_z4 and noc_elab_full
Link reset lead          mesh_small ``reset_first_rst_1``, ``reset_first_rst_all`` and the ``rst_ports_*`` runs;
                         tile_pwr ``tile_reset_ports``, ``tile_reset_off_ports``, ``tile_reset_ports_selftest``;
                         ``bn_tile_chk`` and ``bn_csr_chk`` in every run
Router domain reset      tile_pwr ``tile_router_reset_ports``, ``tile_reset_off``; mesh_small
                         ``rst_ports_pwr_random_off``, ``rst_ports_pwr_commit_off``, ``rst_ports_pwr_reset_off``,
                         ``pwr_reset_off``
=======================  =============================================================================================
