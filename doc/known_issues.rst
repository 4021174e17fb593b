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
   * - Cost network (``bn_cost``)
     - Deferred to the second build step. Cost selection falls back to the
       fixed pick and the cost sideband carries nothing.
   * - Power management (``bn_pwr``)
     - Deferred to the third build step. Routers are always clocked and
       powered, ``pctl_off_req`` is 0 and ``pctl_off_ack`` is ignored.
   * - Register block (``bn_csr``)
     - Deferred to the last build step. Every APB transfer answers PSLVERR
       and the tier runs fixed settings (XYZ, buffer-level selection, no
       injection hold).
   * - Balanced and conventional modes at the tier
     - No register block to select them, so the network runs XYZ only.
       The router and route unit tests do cover both modes.
   * - Mode taken from a neighbor after a lone ``por_n``
     - Needs the register block. Until then every tier runs the same fixed
       mode, so no mismatch can arise.
   * - Saturation target (0.30 flits/cycle/node) and the comparison with
       conventional mode
     - Needs balanced mode and cost selection at the tier. Not measured.
   * - Power targets (enable ratio, gating after 2,000 idle cycles, wake
       penalty) and the OpenSTA power report
     - Need ``bn_pwr``. Not measured.
   * - Cost convergence within 576 cycles
     - Needs ``bn_cost``. Not measured.
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. Its effect on throughput is to be measured
       once the cost network exists.
   * - Functional coverage, formal proofs and mutant results
     - None are recorded in this version, so no figures are claimed.

Specification and RTL differences
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Write closed by a poisoned tail
     - The specification requires BRESP SLVERR from the target NI. The
       target NI currently returns the slice's BRESP. The initiator normally
       discards that answer as stale, so no master is known to see it, but a
       partly written burst must not be reported OKAY.
