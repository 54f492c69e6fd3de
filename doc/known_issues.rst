Known issues
============

This list holds every failing test, missed target and feature not yet built,
one line each with its reason. A release has all its features and no known
data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``make pnr`` does not exist, so there is no layout, no routed timing
       at the slow and fast corners, no equivalence check of the routed
       netlist and no gate-level test. Hold is not repaired (-15.7 ps before
       layout on flops that capture input ports directly).
     - The layout flow and its config are not written yet. Hold repair is a
       layout step.
   * - The reference network figure over the 640x360 pyramid is an estimate.
     - ``make test-all`` runs one full-size scale and scales each layer's
       counter to the other 21 scales by its issue count. This scales each
       layer's fixed start cost with its compute, so the smallest scales are
       underestimated, by far less than the margin to the target.
   * - No test covers the WBUF_ROWS layer check.
     - The WINDOW check rejects every layer that would fail it in every
       supported build, so no legal entry reaches it.
   * - ``make coverage`` and ``make formal`` do not exist.
     - Line and branch coverage and the proofs of the bank rule and the
       event queue are still being added.
   * - ``make mutants`` has 3 survivors (m01, m10, m26), 1 time-out (m30) and
       4 host mutants not yet run (m04, m09, m15, m16).
     - The table records the first run, made before the host unit test
       joined the regression. The survivors need new tests or proofs of
       equivalence.
