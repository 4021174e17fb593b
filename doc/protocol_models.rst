Protocol Models
===============

The end-to-end ordering and recovery scheme and the initiator's per-ID
release list were model-checked in Murphi before their RTL was written. Both
models are under ``dv/model/murphi`` and ``make model`` runs them with rumur
(``scripts/run_models.sh``). The run is outside CI. It fails if a model finds
an error, cannot be generated or compiled, or runs past five minutes.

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

Results
-------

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

Each variant turns one earlier rule back on (a ``false`` switch at the top of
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
