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
   * - Cost network (``bn_cost``) and cost selection
     - Second build step. Cost selection takes the fixed pick.
   * - Power management (``bn_pwr``), every power state and all gating
     - Third build step. Routers are always clocked and powered.
   * - Register block (``bn_csr``) and every register
     - Last build step. Every APB transfer answers PSLVERR.
   * - Mode changes
     - Need the register block. The tier runs XYZ only.
   * - Cost table ignores the arrival port (review finding DR-16)
     - Accepted approximation. Its effect is to be measured with the cost
       network.
   * - Formal proofs (``make formal``)
     - Not written. No proof is claimed.
   * - Coverage (``make coverage``)
     - Not collected. No line, branch or cover-point figure is claimed.
   * - Saturation and throughput tests
     - Need balanced mode and cost selection at the tier. Not measured.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - CI time of ten minutes
     - Missed. The full-mesh testbench alone takes many minutes to build.
   * - ``make pnr``
     - Not run. No layout, routing or sign-off timing result is claimed.
