Protocol Models
===============

The end-to-end ordering and recovery scheme, the initiator's per-ID release
list and the power handshake between neighbors were model-checked in Murphi
before their RTL was written. The models are under ``dv/model/murphi`` and
``make model`` runs them with rumur (``scripts/run_models.sh``), installing
rumur first where apt is available. The run is outside CI. It fails if a
model finds an error, cannot be generated or compiled, or runs past five
minutes.

Message model (bn_order.m)
--------------------------

The message model has two initiators and two targets, initiator i and
target t sitting in tier i and tier t. Each initiator has two slots that it
reserves before it issues, and it may also address an unmapped target that
it answers itself with DECERR. The network is abstract:

* Write requests travel on one FIFO per initiator and target, which is what
  the fixed pick on REQ0 gives.
* Read requests and all responses sit in one unordered pool, so any of them
  may overtake any other.
* The target NI and the slice keep separate in-order queues, and the target
  pairs each slice answer with the head of its context queue.
* A reset event in one tier drops that tier's initiator transactions and its
  target and slice queues. While the tier is in reset, any message with an
  end in that tier may be lost, and a multi-flit packet sent from it into the
  other tier may be closed with a poisoned tail. The other tier learns of the
  event later and enters recovery, with the rules of the Interface
  Specification (section Recovery).

A message that arrives where a state does not expect it is an error. The
model checks:

* responses released in ID order, each for an open transaction,
* a response accepted only by the transaction it belongs to, and a slice
  answer paired only with its own request,
* no live response discarded as stale, and every transaction answered
  exactly once (the run's liveness property also requires the network to
  drain from every state, so the response class never deadlocks),
* a write never performed after its response,
* a write issued before a reset never performed after traffic that a tier
  issued once it had recovered.

Cycle model (bn_id_list.m)
--------------------------

The cycle model is the initiator's per-ID release list with four slots and
two IDs. One rule firing is one clock cycle, in which an allocation, a
response arrival and an arbiter pick may all happen, and every table is read
at the start of the cycle and written at its end. It has exactly the stall
and the bypass stated in the Design Guide (section Initiator NI): an ID in
the release stage is not picked again, and a release of the tail in the
same cycle as an allocation of the same ID makes the new slot the head. It
checks that every live slot is on the list of its ID exactly once, that
releases keep the allocation order of each ID, and that every slot can be
released from every state.

Power handshake model (bn_pwr.m)
--------------------------------

The power model has two routers with a link each way and one NI per
router. Each NI issues one request to the other NI, and the request also
serves as the NI's wake. Each router runs ``bn_pwr`` as the Interface
Specification describes it (section Power states, subsection Neighbor
handshake): Active, clock-gated, drain, isolate, off request, off, power-up,
reset and bring-up, with a tile power controller that acknowledges in any
order the four-phase handshake allows. The idle thresholds are left free, so
a router may start to gate or drain in any state in which it is idle. A
router returns to a neighbor that reads ``sleep`` = 1 only the credits of
flits that neighbor sent it, and lends it no other slot.

Flits, credits, cost entries and the link-down and link-up events travel on
ordered channels, one per direction. ``sleep``, ``hold`` and ``wake``
between the routers are levels read through a copy that may lag by any
amount, which covers the synchronizers on the bond and any phase between the
tiers. A wake that arrives in the cycle a router commits is one of these
orders: the copy changes either just before the commit, which then does not
fire, or just after it, when the router is isolated and aborts.

A message that arrives where a state does not expect it is an error. The
model checks:

* no flit, credit or cost entry reaches a router that is isolated, off or in
  reset, and a clock-gated router captures every flit that reaches it,
* no credit counter exceeds its depth, credits are conserved on every link
  whose two ends are up, and every credit is home when a link goes down,
* every flit reaches its NI exactly once and in order,
* power is removed only from an isolated router that has asked for it,
* from every state, all traffic can still be delivered and every router
  that is waking can become Active (liveness). This includes a router that
  wakes next to a neighbor that is off.

Covers confirm that the run reaches a wake in the commit cycle and in the
isolate cycle, both routers off at once, a router waking beside an off
neighbor, and a wake that waits for the power controller.


.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Run
     - States
     - Result
   * - ``bn_order``
     - 345,437
     - No error, about one minute
   * - ``bn_order``, two resets
     - 90,162
     - No error, about ten seconds
   * - ``bn_id_list``
     - 119,425
     - No error, about ten seconds
   * - ``bn_order``, ``EARLY_SLVERR``
     - found
     - A write answered SLVERR when its initiator enters recovery is
       performed later at the slice
   * - ``bn_order``, ``LOCAL_RECOVERY``
     - found
     - With the reset tier resuming at once, a write it issued before the
       reset lands after newer traffic, or a write lands after its SLVERR
   * - ``bn_order``, ``KEEP_SLICE``
     - found
     - A slice that is not reset with its tier hands an old answer to the
       target NI
   * - ``bn_id_list``, ``NO_BYPASS``
     - found
     - The tail is released while the same ID allocates and the new slot is
       linked behind the freed one
   * - ``bn_id_list``, ``NO_PICK_STALL``
     - found
     - An ID is picked again while its head is in release and the same slot
       is released twice
   * - ``bn_pwr``
     - 1,311,147
     - No error, every cover reached, 298 s while other builds shared the
       machine
   * - ``bn_pwr``, ``EARLY_WITHDRAW``
     - found
     - A drain aborted before the neighbor's ``hold`` arrived is followed by
       a second drain that commits on that old ``hold``, and a cost entry
       or flit enters the isolated router
   * - ``bn_pwr``, ``HOLD_NEEDS_CREDITS``
     - found
     - With ``hold`` waiting for every credit home, an off router answers
       while its cost entry is still in flight (run with the cost sideband
       on). The deadlock form, two routers that abort a drain toward each
       other and wait on their NIs' credits, needs NI flags with a delay,
       which the shipped model leaves out
   * - ``bn_pwr``, ``HOLD_IGNORES_CREDIT``
     - found
     - A router that has just woken lends a credit to a neighbor it still
       reads as awake, and the credit reaches it after it commits
   * - ``bn_pwr``, ``EARLY_UP``
     - found
     - A router raises its links again before the far end has seen them
       fall, and the NI injects on credits from the old session
   * - ``bn_pwr``, ``NI_NO_HOLD``
     - found
     - An NI that is only checked for idle at the commit injects in the
       commit cycle, and its flit enters the isolated router
   * - ``bn_pwr``, ``EARLY_HOLD``
     - found
     - A neighbor answers with a flit still in flight
   * - ``bn_pwr``, ``HOLD_IGNORES_COST``
     - found
     - A neighbor answers with a cost entry still in the crossing FIFO (run
       with the cost sideband on)
   * - ``bn_pwr``, ``STALE_HOLD``
     - found
     - A router drains again while the answer to its last request is still
       high, and commits on it
   * - ``bn_pwr``, ``KEEP_CREDITS``
     - found
     - A neighbor keeps its credits across a power-off and its count
       exceeds the depth after the wake
   * - ``bn_pwr``, ``GATED_MISSES_DOWN``
     - found
     - A clock-gated neighbor does not ungate to clear its counters when a
       link goes down
   * - ``bn_pwr``, ``LEND_TO_SLEEPER``
     - found
     - A receiver lends a neighbor that reads ``sleep`` = 1 slots that are
       not credits of flits it sent, and the counts no longer match when
       that neighbor's link goes down
   * - ``bn_pwr``, ``WAIT_ALL_LINKS``
     - found
     - A waking router that waits for every link never becomes Active
       beside an off neighbor, and the traffic for that neighbor never
       wakes it
   * - ``bn_pwr``, ``WAKE_PULSE``
     - found
     - A one-cycle wake that arrives while ``pctl_off_req`` waits for its
       acknowledge is lost and the waiting flit is never delivered
   * - ``bn_pwr``, ``GATE_NEEDS_WAKE``
     - found
     - A clock-gated router that captures only after a wake loses a flit
       sent without one

Each variant turns one rejected rule back on (a ``false`` switch at the top of
the model is set ``true``), and ``make model`` requires that the model finds
the fault. This keeps the checks honest as the models change. The multi-
threaded search may report either of the two faults of ``LOCAL_RECOVERY``.

Decisions made while writing the models
---------------------------------------

These are now part of the specification:

* A response is accepted only when its slot holds an injected transaction
  with the same epoch. This is how a tier that was reset discards answers to
  the transactions it dropped, because its slots may already hold new,
  not yet injected requests.
* The epoch advances in the reset tier too. It survives ``rst_n``.
* An initiator injects its writes in AW order, so that same-ID writes to one
  target stay in order from the port to the slice.
* A tier already in recovery that sees a further reset event stays in
  recovery and does not advance its epoch again, because it has injected
  nothing since it entered.
* The slice performs a write when it accepts it, and the target NI issues
  requests to the slice in arrival order with one AXI ID.
* Every tier must see a reset event before the reset tier leaves reset. The
  first two-reset run found a deadlock without this: a tier that had
  already left recovery learned of an old event, entered recovery alone and
  waited forever for the others. The tier reset sequencer holds the link
  reset, which also resets the recovery controller, for at least
  2 x ``RST_LEAD`` (16) cycles, and the bond status
  crosses a tier in about three cycles, so the event reaches the far end of
  a four-tier stack in time. A tier that is itself in reset when another
  tier resets needs no notice, because it comes out of reset in recovery.

The power model's first four variants are the faults that the first runs
found in the handshake as first proposed. The decisions they forced are in
the Interface Specification (section Power states, subsection Neighbor
handshake):

* ``sleep`` and ``hold`` are a strict four-phase handshake. A router lowers
  ``sleep`` only once every ``hold`` reads 1, also after an abort, and
  raises it only once every ``hold`` reads 0. A level request that can be
  withdrawn before it is answered lets an old answer be taken for a new one
  on the bond.
* ``hold`` means "nothing in flight toward you", not "every credit home".
  Flits already in the sleeper's buffers keep it from being idle anyway,
  and the credit condition created a circular wait between two routers and
  their NIs.
* Credits count as in flight: a neighbor answers only when no credit it
  lent is still on its way, because a router that has just woken may lend
  before it reads the neighbor's ``sleep``.
* A router raises its links after a power-off only once the far end has
  seen them fall. On the bond this is the existing session rule, and on
  horizontal links it follows from the length of the off period.
* A neighbor that reads ``sleep`` = 1 starts no new packet toward the
  sleeper, so the answer comes in bounded time under load, and the sleeper
  aborts only when the waiting traffic drives ``wake``.
* Each NI answers ``sleep`` like a neighbor. Checking only that the NIs are
  idle at the commit loses a flit injected in the commit cycle.
* A clock-gated router is not asleep for selection, and only a power-off
  uses ``sleep``, because the lookahead wake hides the gated wake.

What the models leave out
-------------------------

The message model was cut down to finish well inside five minutes. A first
version with two IDs, two epoch values, two reset events and two
transactions per initiator passed 22 million states without finishing, and
two IDs alone, or two resets with the full transaction count, still ran
past five minutes. The shipped model therefore has:

* one AXI ID, so two IDs interleaving are not modeled (their lists are
  independent),
* one epoch value, so every epoch is reused. Correctness then rests on the
  quiet-network rule alone, which also covers a lone ``por_n`` that returns
  the epoch to zero,
* one reset event per run, of ``rst_n`` or ``por_n`` in either tier,
* two transactions from the first initiator and one from the second,
* no flits, credits, link bring-up or burst lengths, and no data values
  (transactions are followed by identity).

A second run of the same model allows two reset events and two epoch
values, so that ``por_n`` can return an epoch to a value still in flight,
with one transaction per initiator.

Link bring-up, credits and poisoned tails at flit level are covered by the
vertical link testbench instead. The cycle model leaves out the read-data
beats (a release is one cycle) and the write side, which uses the same list.

The message model's target NI answers a write closed by a poisoned tail
with SLVERR. The design returns the slice's BRESP instead (Interface
Specification, section Errors) and relies on the initiator to discard that
answer as stale, because a link goes down only with a reset event that has
already advanced the initiator's epoch. The model has not been run with the
slice's answer in this case.

The power model was cut down to finish within five minutes. Versions with
two requests from one NI, or with drains not bounded, ran past five minutes
without an error. The shipped model has:

* one request per NI, one flit per packet and one VC of depth 1,
* the cost sideband off in the clean run. It is on in the
  ``HOLD_IGNORES_COST`` variant, and a clean run with it on and one drain
  per router passed 2.4 million states without an error before it was
  stopped at the time limit,
* at most two drains and one power-off per router per run,
* flags between a router and its own NIs read without delay, and the
  ejection side of each NI as a sink with no credits. An NI therefore never
  injects in the cycle its router raises ``sleep``, which the design allows,
* the two routers symmetric (one request each), so that rumur's symmetry
  reduction applies,
* a horizontal link with arbitrary delays in place of the bond. The
  vertical link's own session rules (gray-coded credit counts, the crossing
  FIFO, poisoned tails) are not modeled again and are covered by the
  vertical link testbench,
* no tier reset and no reset during the power controller handshake. The
  controller rule that makes such a reset safe is in the specification and
  has a directed test.

